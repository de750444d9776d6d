module mcd_chflt_tree #(
    parameter integer NUM = 4,
    parameter integer W = 32,
    parameter integer TAG_W = 1,
    parameter [NUM*8-1:0] ROW_LSB = {NUM{8'd0}},
    parameter [NUM*8-1:0] ROW_W = {NUM{8'd0}},
    parameter [W-1:0] CONSTANT = {W{1'b0}},
    parameter integer SPLIT = 0,
    parameter integer SAVE_REG = 0
) (
    clk,
    rst_n,
    in_vld,
    in_tag,
    in_rows,
    out_vld,
    out_tag,
    out_sum
);

  input wire clk;
  input wire rst_n;
  input wire in_vld;
  input wire [TAG_W-1:0] in_tag;
  input wire [NUM*W-1:0] in_rows;
  output wire out_vld;
  output wire [TAG_W-1:0] out_tag;
  output wire [W-1:0] out_sum;

  // registers follow level SPLIT (none at 0), the last level with SAVE_REG
  // and always the add, so the latency does not depend on NUM
  localparam integer ROWS = NUM + 1;

  function integer row_count(input integer level);
    integer index;
    begin
      row_count = ROWS;
      for (index = 0; index < level; index = index + 1) begin
        if (row_count > 2) begin
          row_count = row_count - row_count / 3;
        end
      end
    end
  endfunction

  function integer level_count(input integer rows);
    integer count;
    begin
      level_count = 0;
      count = rows;
      while (count > 2) begin
        count = count - count / 3;
        level_count = level_count + 1;
      end
    end
  endfunction

  localparam integer LEVELS = level_count(ROWS);
  localparam integer MIDDLE = (SPLIT > LEVELS) ? LEVELS : SPLIT;

  // bits a row can set, all of W where ROW_W gives 0
  function [W-1:0] row_mask(input integer row);
    integer lsb;
    integer width;
    reg [2*W-1:0] ones;
    begin
      lsb   = {24'd0, ROW_LSB[row*8+:8]};
      width = {24'd0, ROW_W[row*8+:8]};
      if (width == 0) begin
        width = W;
      end
      ones = {(2 * W) {1'b0}};
      ones[W-1:0] = {W{1'b1}};
      ones = (ones >> (W - width)) << lsb;
      row_mask = ones[W-1:0];
    end
  endfunction

  genvar level;
  genvar group;
  genvar row;
  genvar step;
  generate
    for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
      localparam integer COUNT = row_count(level);
      localparam integer DEPTH = ((level == MIDDLE && level > 0) ? 1 : 0) +
          ((level == LEVELS && SAVE_REG != 0) ? 1 : 0);
      wire [COUNT*W-1:0] comb;
      wire comb_vld;
      wire [TAG_W-1:0] comb_tag;
      wire [COUNT*W-1:0] rows;
      wire vld;
      wire [TAG_W-1:0] tag;

      if (level == 0) begin : g_input
        for (row = 0; row < NUM; row = row + 1) begin : g_row
          assign comb[row*W+:W] = in_rows[row*W+:W] & row_mask(row);
        end
        assign comb[NUM*W+:W] = CONSTANT;
        assign comb_vld = in_vld;
        assign comb_tag = in_tag;
      end else begin : g_compress
        localparam integer PREV = row_count(level - 1);
        localparam integer GROUPS = PREV / 3;

        for (group = 0; group < GROUPS; group = group + 1) begin : g_group
          wire [W-1:0] a = g_level[level-1].rows[(3*group)*W+:W];
          wire [W-1:0] b = g_level[level-1].rows[(3*group+1)*W+:W];
          wire [W-1:0] c = g_level[level-1].rows[(3*group+2)*W+:W];
          // the carry out of the top bit is dropped, the sum is modulo 2^W
          // verilator lint_off UNUSEDSIGNAL
          wire [W-1:0] majority = (a & b) | (a & c) | (b & c);
          // verilator lint_on UNUSEDSIGNAL

          assign comb[(2*group)*W+:W]   = a ^ b ^ c;
          assign comb[(2*group+1)*W+:W] = {majority[W-2:0], 1'b0};
        end

        for (row = 3 * GROUPS; row < PREV; row = row + 1) begin : g_pass
          assign comb[(row-GROUPS)*W+:W] = g_level[level-1].rows[row*W+:W];
        end

        assign comb_vld = g_level[level-1].vld;
        assign comb_tag = g_level[level-1].tag;
      end

      if (DEPTH == 0) begin : g_comb
        assign rows = comb;
        assign vld  = comb_vld;
        assign tag  = comb_tag;
      end else begin : g_reg
        for (step = 0; step < DEPTH; step = step + 1) begin : g_step
          reg [COUNT*W-1:0] rows_q;
          reg vld_q;
          reg [TAG_W-1:0] tag_q;
          wire [COUNT*W-1:0] rows_d;
          wire vld_d;
          wire [TAG_W-1:0] tag_d;

          if (step == 0) begin : g_first
            assign rows_d = comb;
            assign vld_d  = comb_vld;
            assign tag_d  = comb_tag;
          end else begin : g_next
            assign rows_d = g_step[step-1].rows_q;
            assign vld_d  = g_step[step-1].vld_q;
            assign tag_d  = g_step[step-1].tag_q;
          end

          always @(posedge clk) begin
            rows_q <= rows_d;
          end

          always @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              vld_q <= 1'b0;
              tag_q <= {TAG_W{1'b0}};
            end else begin
              vld_q <= vld_d;
              tag_q <= tag_d;
            end
          end
        end

        assign rows = g_step[DEPTH-1].rows_q;
        assign vld  = g_step[DEPTH-1].vld_q;
        assign tag  = g_step[DEPTH-1].tag_q;
      end
    end
  endgenerate

  // carry-propagate add
  localparam integer LAST = row_count(LEVELS);

  reg [W-1:0] sum_q;
  reg vld_q;
  reg [TAG_W-1:0] tag_q;

  wire [W-1:0] first = g_level[LEVELS].rows[W-1:0];
  wire [W-1:0] second;

  generate
    if (LAST > 1) begin : g_two
      assign second = g_level[LEVELS].rows[W+:W];
    end else begin : g_one
      assign second = {W{1'b0}};
    end
  endgenerate

  always @(posedge clk) begin
    sum_q <= first + second;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) {vld_q, tag_q} <= {(TAG_W + 1) {1'b0}};
    else {vld_q, tag_q} <= {g_level[LEVELS].vld, g_level[LEVELS].tag};
  end

  assign out_vld = vld_q;
  assign out_tag = tag_q;
  assign out_sum = sum_q;

endmodule
