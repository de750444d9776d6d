module mcd_chflt_tree #(
    parameter integer NUM = 4,
    parameter integer W = 40,
    parameter integer TAG_W = 1,
    parameter integer REG_LAST = 1
) (
    input wire clk,
    input wire rst_n,
    input wire in_vld,
    input wire [TAG_W-1:0] in_tag,
    input wire [NUM*W-1:0] in_terms,
    output wire out_vld,
    output wire [TAG_W-1:0] out_tag,
    output wire [W-1:0] out_sum
);

  // a register follows every second adder level, and the last level when
  // REG_LAST is set
  localparam integer LEVELS = (NUM > 1) ? $clog2(NUM) : 1;

  genvar level;
  genvar pair;
  generate
    for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
      localparam integer COUNT = (NUM + (1 << level) - 1) >> level;
      wire [COUNT*W-1:0] sums;
      wire vld;
      wire [TAG_W-1:0] tag;

      if (level == 0) begin : g_input
        assign sums = in_terms;
        assign vld  = in_vld;
        assign tag  = in_tag;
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

        if ((level % 2 == 0) || (level == LEVELS && REG_LAST != 0)) begin : g_reg
          reg [COUNT*W-1:0] sums_q;
          reg vld_q;
          reg [TAG_W-1:0] tag_q;

          always @(posedge clk) begin
            sums_q <= comb;
          end

          always @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              vld_q <= 1'b0;
              tag_q <= {TAG_W{1'b0}};
            end else begin
              vld_q <= g_level[level-1].vld;
              tag_q <= g_level[level-1].tag;
            end
          end

          assign sums = sums_q;
          assign vld  = vld_q;
          assign tag  = tag_q;
        end else begin : g_comb
          assign sums = comb;
          assign vld  = g_level[level-1].vld;
          assign tag  = g_level[level-1].tag;
        end
      end
    end
  endgenerate

  assign out_vld = g_level[LEVELS].vld;
  assign out_tag = g_level[LEVELS].tag;
  assign out_sum = g_level[LEVELS].sums[W-1:0];

endmodule
