module mcd_chflt_tree #(
    parameter integer NUM = 4,
    parameter integer W = 40,
    parameter integer TAG_W = 1,
    parameter integer REG_LAST = 1,
    parameter [NUM*8-1:0] TERM_W = {NUM{8'd0}}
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

  // signed width of each term, W where TERM_W gives 0
  function integer term_width(input integer index);
    begin
      term_width = {24'd0, TERM_W[index*8+:8]};
      if (term_width == 0 || term_width > W) begin
        term_width = W;
      end
    end
  endfunction

  // every node holds the exact sum of its terms, one bit wider than its
  // widest child
  function integer node_width(input integer level, input integer index);
    integer first;
    integer last;
    integer term;
    begin
      first = index << level;
      last  = ((index + 1) << level) - 1;
      if (last > NUM - 1) begin
        last = NUM - 1;
      end
      node_width = 0;
      for (term = first; term <= last; term = term + 1) begin
        if (term_width(term) > node_width) begin
          node_width = term_width(term);
        end
      end
      node_width = node_width + $clog2(last - first + 1);
      if (node_width > W) begin
        node_width = W;
      end
    end
  endfunction

  genvar level;
  genvar node;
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

        for (node = 0; node < COUNT; node = node + 1) begin : g_node
          localparam integer NW = node_width(level, node);
          // verilator lint_off UNUSEDSIGNAL
          wire [ W-1:0] left = g_level[level-1].sums[2*node*W+:W];
          wire [ W-1:0] right;
          // verilator lint_on UNUSEDSIGNAL
          wire [NW-1:0] sum;

          if (2 * node + 1 < PREV) begin : g_add
            assign right = g_level[level-1].sums[(2*node+1)*W+:W];
            assign sum   = left[NW-1:0] + right[NW-1:0];
          end else begin : g_pass
            assign right = {W{1'b0}};
            assign sum   = left[NW-1:0];
          end

          if ((level % 2 == 0) || (level == LEVELS && REG_LAST != 0)) begin : g_reg
            reg [NW-1:0] sum_q;

            always @(posedge clk) begin
              sum_q <= sum;
            end

            if (NW < W) begin : g_extend
              assign comb[node*W+:W] = {{(W - NW) {sum_q[NW-1]}}, sum_q};
            end else begin : g_full
              assign comb[node*W+:W] = sum_q;
            end
          end else if (NW < W) begin : g_extend
            assign comb[node*W+:W] = {{(W - NW) {sum[NW-1]}}, sum};
          end else begin : g_full
            assign comb[node*W+:W] = sum;
          end
        end

        if ((level % 2 == 0) || (level == LEVELS && REG_LAST != 0)) begin : g_reg
          reg vld_q;
          reg [TAG_W-1:0] tag_q;

          always @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              vld_q <= 1'b0;
              tag_q <= {TAG_W{1'b0}};
            end else begin
              vld_q <= g_level[level-1].vld;
              tag_q <= g_level[level-1].tag;
            end
          end

          assign sums = comb;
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
