module mcd_mf_tree #(
    parameter integer NUM = 18,
    parameter integer W   = 32
) (
    clk,
    in_terms,
    out_sum
);

  input wire clk;
  input wire [NUM*W-1:0] in_terms;
  output wire [W-1:0] out_sum;

  // a register follows every second adder level, and the last level is left
  // to the stage that rounds the sum
  localparam integer LEVELS = (NUM > 1) ? $clog2(NUM) : 1;

  genvar level;
  genvar pair;
  generate
    for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
      localparam integer COUNT = (NUM + (1 << level) - 1) >> level;
      wire [COUNT*W-1:0] sums;

      if (level == 0) begin : g_input
        assign sums = in_terms;
      end else begin : g_adder
        localparam integer PREV = (NUM + (1 << (level - 1)) - 1) >> (level - 1);
        wire [COUNT*W-1:0] comb;

        for (pair = 0; pair < COUNT; pair = pair + 1) begin : g_pair
          if (2 * pair + 1 < PREV) begin : g_add
            assign comb[pair*W+:W] = g_level[level-1].sums[2*pair*W+:W] +
                g_level[level-1].sums[(2*pair+1)*W+:W];
          end else begin : g_pass
            assign comb[pair*W+:W] = g_level[level-1].sums[2*pair*W+:W];
          end
        end

        if ((level % 2 == 0) && (level != LEVELS)) begin : g_reg
          reg [COUNT*W-1:0] sums_q;

          always @(posedge clk) begin
            sums_q <= comb;
          end

          assign sums = sums_q;
        end else begin : g_comb
          assign sums = comb;
        end
      end
    end
  endgenerate

  assign out_sum = g_level[LEVELS].sums[W-1:0];

endmodule
