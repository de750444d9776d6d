module mcd_chflt_aa #(
    parameter integer NUM_CHANNELS = 8
) (
    input wire clk,
    input wire rst_n,

    input wire aa_in_vld,
    input wire [12:0] aa_in_hdr,
    input wire [2:0] aa_in_set,
    input wire [17:0] aa_in_i,
    input wire [17:0] aa_in_q,

    output reg aa_out_vld,
    output reg [12:0] aa_out_hdr,
    output reg [17:0] aa_out_i,
    output reg [17:0] aa_out_q
);

  `include "mcd_defs.vh"
  `include "mcd_chflt_defs.vh"

  localparam integer N = NUM_CHANNELS;
  localparam integer AW = (N > 1) ? $clog2(N) : 1;
  localparam integer SW = MCD_SW;
  localparam integer PW = SW + 1;
  localparam integer FW = CHFLT_AA_FIELD_W;
  localparam integer W = CHFLT_AA_ACC_W;
  localparam integer TAPS = CHFLT_AA_TAPS;
  localparam integer PAIRS = CHFLT_AA_PAIRS;
  localparam integer LINE_W = (TAPS - 1) * 2 * SW;

  // radix-4 booth rows of pair k, ordered by row index and then by pair so
  // that rows of one weight meet in the carry-save levels
  function integer booth_rows(input integer pair);
    begin
      booth_rows = ({28'd0, CHFLT_AA_COEF_BITS[pair*4+:4]} + 1) / 2;
    end
  endfunction

  function integer row_index(input integer pair, input integer row);
    integer index;
    integer other;
    begin
      row_index = 0;
      for (index = 0; index <= row; index = index + 1) begin
        for (other = 0; other < PAIRS; other = other + 1) begin
          if ((index < row || other < pair) && booth_rows(other) > index) begin
            row_index = row_index + 1;
          end
        end
      end
    end
  endfunction

  localparam integer MAX_ROWS = (CHFLT_AA_FIELD_W + 1) / 2;
  localparam integer ROWS = row_index(0, MAX_ROWS);
  localparam integer BW = PW + 1;

  function [(ROWS+1)*8-1:0] row_lsbs(input integer pairs);
    integer pair;
    integer row;
    // only the low byte of the place is stored
    // verilator lint_off UNUSEDSIGNAL
    integer lsb;
    // verilator lint_on UNUSEDSIGNAL
    begin
      row_lsbs = {((ROWS + 1) * 8) {1'b0}};
      for (pair = 0; pair < pairs; pair = pair + 1) begin
        for (row = 0; row < booth_rows(pair); row = row + 1) begin
          lsb = 2 * row;
          row_lsbs[row_index(pair, row)*8+:8] = lsb[7:0];
        end
      end
    end
  endfunction

  // each row carries 2^BW-1 extra from its inverted sign bit, taken back here
  // together with the rounding constant
  function [W-1:0] row_constant(input integer pairs);
    integer pair;
    reg [63:0] weights;
    reg [63:0] total;
    begin
      total = 64'd1 << (CHFLT_AA_FRAC - 1);
      for (pair = 0; pair < pairs; pair = pair + 1) begin
        weights = ((64'd1 << (2 * booth_rows(pair))) - 64'd1) / 64'd3;
        total   = total - (weights << (BW - 1));
      end
      row_constant = total[W-1:0];
    end
  endfunction

  localparam [7:0] ROW_BITS = BW[7:0];
  localparam [(ROWS+1)*8-1:0] ROW_LSB = row_lsbs(PAIRS);
  localparam [(ROWS+1)*8-1:0] ROW_W = {{8{1'b0}}, {ROWS{ROW_BITS}}};
  localparam [W-1:0] ROW_CONSTANT = row_constant(PAIRS);

  wire [AW-1:0] aa_in_ch = aa_in_hdr[MCD_HDR_CH_LSB+:AW];

  reg aa_vld_s1;
  reg [MCD_HDR_W-1:0] aa_hdr_s1;
  reg [CHFLT_SET_W-1:0] aa_set_s1;
  reg [2*SW-1:0] aa_sample_s1;

  wire [AW-1:0] aa_ch_s1 = aa_hdr_s1[MCD_HDR_CH_LSB+:AW];
  wire aa_flush_s1 = aa_hdr_s1[MCD_HDR_FLUSH];
  wire [LINE_W-1:0] aa_line_s1;
  wire [TAPS*2*SW-1:0] aa_taps_s1 = {(aa_flush_s1 ? {LINE_W{1'b0}} : aa_line_s1), aa_sample_s1};

  // delay line context
  mcd_ram_1r1w #(
      .DW(LINE_W),
      .DEPTH(N)
  ) u_line (
      .clk(clk),
      .we(aa_vld_s1),
      .waddr(aa_ch_s1),
      .wdata(aa_taps_s1[LINE_W-1:0]),
      .re(aa_in_vld),
      .raddr(aa_in_ch),
      .rdata(aa_line_s1)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aa_vld_s1 <= 1'b0;
      aa_hdr_s1 <= {MCD_HDR_W{1'b0}};
      aa_set_s1 <= {CHFLT_SET_W{1'b0}};
    end else begin
      aa_vld_s1 <= aa_in_vld;
      aa_hdr_s1 <= aa_in_hdr;
      aa_set_s1 <= aa_in_set;
    end
  end

  always @(posedge clk) begin
    aa_sample_s1 <= {aa_in_q, aa_in_i};
  end

  // fold
  reg aa_vld_s2;
  reg [MCD_HDR_W-1:0] aa_hdr_s2;
  reg [CHFLT_SET_W-1:0] aa_set_s2;
  reg [PAIRS*2*PW-1:0] aa_pre_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aa_vld_s2 <= 1'b0;
      aa_hdr_s2 <= {MCD_HDR_W{1'b0}};
      aa_set_s2 <= {CHFLT_SET_W{1'b0}};
    end else begin
      aa_vld_s2 <= aa_vld_s1;
      aa_hdr_s2 <= aa_hdr_s1;
      aa_set_s2 <= aa_set_s1;
    end
  end

  genvar pair;
  genvar part;
  generate
    for (part = 0; part < 2; part = part + 1) begin : g_fold_part
      for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_fold
        if (pair == PAIRS - 1) begin : g_centre
          wire [SW-1:0] centre = aa_taps_s1[(pair*2+part)*SW+:SW];

          always @(posedge clk) begin
            aa_pre_s2[(pair*2+part)*PW+:PW] <= {centre[SW-1], centre};
          end
        end else begin : g_pair
          wire [SW-1:0] outer = aa_taps_s1[(pair*2+part)*SW+:SW];
          wire [SW-1:0] inner = aa_taps_s1[((TAPS-1-pair)*2+part)*SW+:SW];

          always @(posedge clk) begin
            aa_pre_s2[(pair*2+part)*PW+:PW] <= {outer[SW-1], outer} + {inner[SW-1], inner};
          end
        end
      end
    end
  endgenerate

  // the complement of every negative booth row needs a one at the row's
  // weight, and these ones depend on the set alone, so their sum is formed
  // a cycle early and enters the trees as one row
  // verilator lint_off UNUSEDSIGNAL
  wire [PAIRS*FW-1:0] aa_early_coef_s1;
  // verilator lint_on UNUSEDSIGNAL
  wire [PAIRS*W-1:0] aa_negative_s1;
  reg [W-1:0] aa_negative_s2;

  mcd_chflt_aa_coef u_early_coef (
      .set (aa_set_s1),
      .coef(aa_early_coef_s1)
  );

  genvar row;
  generate
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_negative
      localparam integer CB = {28'd0, CHFLT_AA_COEF_BITS[pair*4+:4]};
      wire [CB-1:0] coef = aa_early_coef_s1[pair*FW+:CB];
      // the top sign bit is read only when CB is odd
      // verilator lint_off UNUSEDSIGNAL
      wire [CB+1:0] digits = {coef[CB-1], coef, 1'b0};
      // verilator lint_on UNUSEDSIGNAL
      wire [ W-1:0] ones;

      for (row = 0; row < W / 2; row = row + 1) begin : g_row
        if (row < booth_rows(pair)) begin : g_used
          wire [2:0] bits = digits[2*row+:3];
          assign ones[2*row] = bits[2] && !(bits[1] && bits[0]);
        end else begin : g_unused
          assign ones[2*row] = 1'b0;
        end
        assign ones[2*row+1] = 1'b0;
      end

      if (pair == 0) begin : g_first
        assign aa_negative_s1[pair*W+:W] = ones;
      end else begin : g_next
        assign aa_negative_s1[pair*W+:W] = aa_negative_s1[(pair-1)*W+:W] + ones;
      end
    end
  endgenerate

  always @(posedge clk) begin
    aa_negative_s2 <= aa_negative_s1[(PAIRS-1)*W+:W];
  end

  // booth rows
  // verilator lint_off UNUSEDSIGNAL
  wire [PAIRS*FW-1:0] aa_coef_s2;
  // verilator lint_on UNUSEDSIGNAL

  mcd_chflt_aa_coef u_coef (
      .set (aa_set_s2),
      .coef(aa_coef_s2)
  );

  wire [(ROWS+1)*W-1:0] aa_rows_i_s2;
  wire [(ROWS+1)*W-1:0] aa_rows_q_s2;

  assign aa_rows_i_s2[ROWS*W+:W] = aa_negative_s2;
  assign aa_rows_q_s2[ROWS*W+:W] = aa_negative_s2;

  generate
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_booth
      localparam integer CB = {28'd0, CHFLT_AA_COEF_BITS[pair*4+:4]};
      wire [CB-1:0] coef = aa_coef_s2[pair*FW+:CB];
      // verilator lint_off UNUSEDSIGNAL
      wire [CB+1:0] digits = {coef[CB-1], coef, 1'b0};
      // verilator lint_on UNUSEDSIGNAL
      wire [PW-1:0] pre_i = aa_pre_s2[(pair*2)*PW+:PW];
      wire [PW-1:0] pre_q = aa_pre_s2[(pair*2+1)*PW+:PW];

      for (row = 0; row < booth_rows(pair); row = row + 1) begin : g_row
        localparam integer INDEX = row_index(pair, row);
        wire [2:0] bits = digits[2*row+:3];
        wire negative = bits[2] && !(bits[1] && bits[0]);
        wire one = bits[1] ^ bits[0];
        wire two = (bits == 3'b100) || (bits == 3'b011);
        wire [BW-1:0] magnitude_i = two ? {pre_i, 1'b0} : (one ? {pre_i[PW-1], pre_i} : {BW{1'b0}});
        wire [BW-1:0] magnitude_q = two ? {pre_q, 1'b0} : (one ? {pre_q[PW-1], pre_q} : {BW{1'b0}});
        wire [BW-1:0] signed_i = negative ? ~magnitude_i : magnitude_i;
        wire [BW-1:0] signed_q = negative ? ~magnitude_q : magnitude_q;
        // verilator lint_off UNUSEDSIGNAL
        wire [W+BW-1:0] field_i = {{W{1'b0}}, !signed_i[BW-1], signed_i[BW-2:0]} << (2 * row);
        wire [W+BW-1:0] field_q = {{W{1'b0}}, !signed_q[BW-1], signed_q[BW-2:0]} << (2 * row);
        // verilator lint_on UNUSEDSIGNAL

        assign aa_rows_i_s2[INDEX*W+:W] = field_i[W-1:0];
        assign aa_rows_q_s2[INDEX*W+:W] = field_q[W-1:0];
      end
    end
  endgenerate

  // carry-save trees, registered after six levels, after the last level and
  // after the add
  wire aa_vld_s5;
  wire [MCD_HDR_W-1:0] aa_hdr_s5;
  wire [W-1:0] aa_sum_i_s5;
  wire [W-1:0] aa_sum_q_s5;
  wire aa_unused_vld_s5;
  wire [0:0] aa_unused_tag_s5;

  mcd_chflt_tree #(
      .NUM     (ROWS + 1),
      .W       (W),
      .TAG_W   (MCD_HDR_W),
      .ROW_LSB (ROW_LSB),
      .ROW_W   (ROW_W),
      .CONSTANT(ROW_CONSTANT),
      .SPLIT   (6),
      .SAVE_REG(1)
  ) u_tree_i (
      .clk(clk),
      .rst_n(rst_n),
      .in_vld(aa_vld_s2),
      .in_tag(aa_hdr_s2),
      .in_rows(aa_rows_i_s2),
      .out_vld(aa_vld_s5),
      .out_tag(aa_hdr_s5),
      .out_sum(aa_sum_i_s5)
  );

  mcd_chflt_tree #(
      .NUM     (ROWS + 1),
      .W       (W),
      .TAG_W   (1),
      .ROW_LSB (ROW_LSB),
      .ROW_W   (ROW_W),
      .CONSTANT(ROW_CONSTANT),
      .SPLIT   (6),
      .SAVE_REG(1)
  ) u_tree_q (
      .clk(clk),
      .rst_n(rst_n),
      .in_vld(1'b0),
      .in_tag(1'b0),
      .in_rows(aa_rows_q_s2),
      .out_vld(aa_unused_vld_s5),
      .out_tag(aa_unused_tag_s5),
      .out_sum(aa_sum_q_s5)
  );

  // round and saturate
  wire [SW-1:0] aa_y_i_s5;
  wire [SW-1:0] aa_y_q_s5;

  mcd_chflt_round #(
      .W(W),
      .FRAC(CHFLT_AA_FRAC),
      .OUT_W(SW)
  ) u_round_i (
      .sum(aa_sum_i_s5),
      .y  (aa_y_i_s5)
  );

  mcd_chflt_round #(
      .W(W),
      .FRAC(CHFLT_AA_FRAC),
      .OUT_W(SW)
  ) u_round_q (
      .sum(aa_sum_q_s5),
      .y  (aa_y_q_s5)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aa_out_vld <= 1'b0;
      aa_out_hdr <= {MCD_HDR_W{1'b0}};
    end else begin
      aa_out_vld <= aa_vld_s5;
      aa_out_hdr <= aa_hdr_s5;
    end
  end

  always @(posedge clk) begin
    aa_out_i <= aa_y_i_s5;
    aa_out_q <= aa_y_q_s5;
  end

endmodule
