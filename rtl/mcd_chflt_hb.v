module mcd_chflt_hb #(
    parameter integer NUM_CHANNELS = 8,
    parameter integer STAGE = 0
) (
    clk,
    rst_n,
    hb_in_vld,
    hb_in_hdr,
    hb_in_cfg,
    hb_in_i,
    hb_in_q,
    hb_out_vld,
    hb_out_hdr,
    hb_out_cfg,
    hb_out_i,
    hb_out_q
);

  `include "mcd_defs.vh"
  `include "mcd_chflt_defs.vh"

  input wire clk;
  input wire rst_n;

  input wire hb_in_vld;
  input wire [MCD_HDR_W-1:0] hb_in_hdr;
  input wire [CHFLT_CFG_W-1:0] hb_in_cfg;
  input wire [MCD_SW-1:0] hb_in_i;
  input wire [MCD_SW-1:0] hb_in_q;

  output reg hb_out_vld;
  output reg [MCD_HDR_W-1:0] hb_out_hdr;
  output reg [CHFLT_CFG_W-1:0] hb_out_cfg;
  output reg [MCD_SW-1:0] hb_out_i;
  output reg [MCD_SW-1:0] hb_out_q;

  localparam integer N = NUM_CHANNELS;
  localparam integer AW = (N > 1) ? $clog2(N) : 1;
  localparam integer SW = MCD_SW;
  localparam integer PW = SW + 1;
  localparam integer W = (STAGE == 3) ? CHFLT_HB3_ACC_W :
      (STAGE == 2) ? CHFLT_HB2_ACC_W : (STAGE == 1) ? CHFLT_HB1_ACC_W : CHFLT_HB0_ACC_W;
  localparam integer FRAC = (STAGE == 3) ? CHFLT_HB3_FRAC :
      (STAGE == 2) ? CHFLT_HB2_FRAC : (STAGE == 1) ? CHFLT_HB1_FRAC : CHFLT_HB0_FRAC;
  localparam integer TAPS = (STAGE == 3) ? CHFLT_HB3_TAPS :
      (STAGE == 2) ? CHFLT_HB2_TAPS : (STAGE == 1) ? CHFLT_HB1_TAPS : CHFLT_HB0_TAPS;
  localparam integer CENTRE = (TAPS - 1) / 2;
  localparam integer PAIRS = (CENTRE + 1) / 2;
  localparam integer EVEN_N = (TAPS - 1) / 2;
  localparam integer ODD_N = (CENTRE + 1) / 2;
  localparam integer S2 = 2 * SW;
  localparam integer LINE_W = (EVEN_N + ODD_N) * S2;
  localparam integer DIGITS = 20;
  localparam integer FLAG_W = 3;
  localparam integer TAG_W = 1 + MCD_HDR_W + CHFLT_CFG_W + 2 * SW;

  // coefficient of pair p (taps 2p and TAPS-1-2p), the centre at p = PAIRS
  function integer coef(input integer pair);
    begin
      coef = 0;
      if (pair == PAIRS) begin
        coef = 1 << (FRAC - 1);
      end else begin
        case (STAGE)
          0: coef = (pair == 0) ? CHFLT_HB0_C0 : CHFLT_HB0_C2;
          1: coef = (pair == 0) ? CHFLT_HB1_C0 : CHFLT_HB1_C2;
          2: coef = (pair == 0) ? CHFLT_HB2_C0 : (pair == 1) ? CHFLT_HB2_C2 : CHFLT_HB2_C4;
          default:
          coef = (pair == 0) ? CHFLT_HB3_C0 : (pair == 1) ? CHFLT_HB3_C2 :
              (pair == 2) ? CHFLT_HB3_C4 : (pair == 3) ? CHFLT_HB3_C6 :
              (pair == 4) ? CHFLT_HB3_C8 : (pair == 5) ? CHFLT_HB3_C10 : CHFLT_HB3_C12;
        endcase
      end
    end
  endfunction

  // canonical signed digit of value at a bit position, -1, 0 or +1
  function integer csd_digit(input integer value, input integer position);
    integer rest;
    integer digit;
    integer index;
    begin
      rest = value;
      csd_digit = 0;
      for (index = 0; index <= position; index = index + 1) begin
        digit = 0;
        if ((rest & 1) != 0) begin
          digit = 2 - (rest & 3);
        end
        if (index == position) begin
          csd_digit = digit;
        end
        rest = (rest - digit) >>> 1;
      end
    end
  endfunction

  // nonzero digits of value below a bit position
  function integer csd_count(input integer value, input integer position);
    integer rest;
    integer digit;
    integer index;
    begin
      rest = value;
      csd_count = 0;
      for (index = 0; index < position; index = index + 1) begin
        digit = 0;
        if ((rest & 1) != 0) begin
          digit = 2 - (rest & 3);
          csd_count = csd_count + 1;
        end
        rest = (rest - digit) >>> 1;
      end
    end
  endfunction

  // first term of a pair and the totals
  function integer term_base(input integer pair);
    integer index;
    begin
      term_base = 0;
      for (index = 0; index < pair; index = index + 1) begin
        term_base = term_base + csd_count(coef(index), DIGITS);
      end
    end
  endfunction

  localparam integer TERMS = term_base(PAIRS + 1);

  localparam integer DROP = FRAC - CHFLT_GUARD;

  // each row keeps its bits from DROP up, and the constant takes back the
  // sign offsets, adds the one of every negative digit, the mean of the bits
  // each row drops and the rounding constant
  function [TERMS*8-1:0] term_places(input integer pairs, input integer high);
    integer index;
    integer position;
    // only the low byte of each is stored
    // verilator lint_off UNUSEDSIGNAL
    integer lsb;
    integer width;
    // verilator lint_on UNUSEDSIGNAL
    begin
      term_places = {(TERMS * 8) {1'b0}};
      for (index = 0; index <= pairs; index = index + 1) begin
        for (position = 0; position < DIGITS; position = position + 1) begin
          lsb   = (position < DROP) ? DROP : position;
          width = (high != 0) ? position + PW - lsb : lsb;
          if (csd_digit(coef(index), position) != 0) begin
            term_places[(term_base(index)+csd_count(coef(index), position))*8+:8] = width[7:0];
          end
        end
      end
    end
  endfunction

  function [W-1:0] term_constant(input integer pairs);
    integer index;
    integer position;
    reg [63:0] total;
    begin
      total = 64'd1 << (FRAC - 1);
      for (index = 0; index <= pairs; index = index + 1) begin
        for (position = 0; position < DIGITS; position = position + 1) begin
          if (csd_digit(coef(index), position) != 0) begin
            total = total - (64'd1 << (PW - 1 + position));
            if (position < DROP) begin
              total = total + (((64'd1 << DROP) - (64'd1 << position)) >> 1);
            end
          end
          if (csd_digit(coef(index), position) < 0) begin
            total = total + (64'd1 << position);
          end
        end
      end
      term_constant = total[W-1:0];
    end
  endfunction

  localparam [TERMS*8-1:0] TERM_LSB = term_places(PAIRS, 0);
  localparam [TERMS*8-1:0] TERM_W = term_places(PAIRS, 1);
  localparam [W-1:0] TERM_CONSTANT = term_constant(PAIRS);

  // lowest halfband count that uses this stage
  localparam integer FIRST_STAGE_COUNT = CHFLT_NUM_HB - STAGE;
  localparam [MCD_HB_W-1:0] FIRST_COUNT = FIRST_STAGE_COUNT[MCD_HB_W-1:0];

  wire [AW-1:0] hb_in_ch = hb_in_hdr[MCD_HDR_CH_LSB+:AW];
  wire [MCD_HB_W-1:0] hb_in_count = hb_in_cfg[CHFLT_CFG_HB_LSB+:MCD_HB_W];
  wire hb_in_use = (hb_in_count >= FIRST_COUNT);

  reg hb_vld_s1;
  reg hb_use_s1;
  reg [MCD_HDR_W-1:0] hb_hdr_s1;
  reg [CHFLT_CFG_W-1:0] hb_cfg_s1;
  reg [2*SW-1:0] hb_sample_s1;

  wire [AW-1:0] hb_ch_s1 = hb_hdr_s1[MCD_HDR_CH_LSB+:AW];
  wire hb_flush_s1 = hb_hdr_s1[MCD_HDR_FLUSH];
  wire hb_we_s1 = hb_vld_s1 && hb_use_s1;
  wire [LINE_W-1:0] hb_line_s1;
  wire [LINE_W-1:0] hb_wdata_s1;
  wire [LINE_W-1:0] hb_past_s1 = hb_flush_s1 ? {LINE_W{1'b0}} : hb_line_s1;

  // the context keeps the even samples for the outer taps and, shifted only
  // by absorbed items, the odd samples that are still to reach the centre
  wire [EVEN_N*S2-1:0] hb_even_s1 = hb_past_s1[EVEN_N*S2-1:0];
  wire [ODD_N*S2-1:0] hb_odd_s1 = hb_past_s1[LINE_W-1:EVEN_N*S2];
  // odd taps off the centre have zero coefficients and are not read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TAPS*S2-1:0] hb_taps_s1;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar tap;
  generate
    for (tap = 0; tap < TAPS; tap = tap + 1) begin : g_tap
      if (tap == 0) begin : g_new
        assign hb_taps_s1[tap*S2+:S2] = hb_sample_s1;
      end else if (tap % 2 == 0) begin : g_even
        assign hb_taps_s1[tap*S2+:S2] = hb_even_s1[(tap/2-1)*S2+:S2];
      end else if (tap == CENTRE) begin : g_centre
        assign hb_taps_s1[tap*S2+:S2] = hb_odd_s1[(ODD_N-1)*S2+:S2];
      end else begin : g_zero
        assign hb_taps_s1[tap*S2+:S2] = {S2{1'b0}};
      end
    end
  endgenerate

  // delay line context
  mcd_ram_1r1w #(
      .DW(LINE_W),
      .DEPTH(N)
  ) u_line (
      .clk(clk),
      .we(hb_we_s1),
      .waddr(hb_ch_s1),
      .wdata(hb_wdata_s1),
      .re(hb_in_vld && hb_in_use),
      .raddr(hb_in_ch),
      .rdata(hb_line_s1)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hb_vld_s1 <= 1'b0;
      hb_use_s1 <= 1'b0;
      hb_hdr_s1 <= {MCD_HDR_W{1'b0}};
      hb_cfg_s1 <= {CHFLT_CFG_W{1'b0}};
    end else begin
      hb_vld_s1 <= hb_in_vld;
      hb_use_s1 <= hb_in_use;
      hb_hdr_s1 <= hb_in_hdr;
      hb_cfg_s1 <= hb_in_cfg;
    end
  end

  always @(posedge clk) begin
    hb_sample_s1 <= {hb_in_q, hb_in_i};
  end

  // decimation phase and held flags
  wire [FLAG_W-1:0] hb_flags_s1 = hb_hdr_s1[FLAG_W-1:0];

  reg [N-1:0] hb_odd_q;
  reg [N*FLAG_W-1:0] hb_pend_q;

  wire hb_emit_s1 = hb_flush_s1 || !hb_odd_q[hb_ch_s1];

  assign hb_wdata_s1 = hb_emit_s1 ?
      {hb_odd_s1, hb_even_s1[(EVEN_N-1)*S2-1:0], hb_sample_s1} :
      {hb_odd_s1[(ODD_N-1)*S2-1:0], hb_sample_s1, hb_even_s1};
  wire [FLAG_W-1:0] hb_pend_s1 = hb_pend_q[hb_ch_s1*FLAG_W+:FLAG_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hb_odd_q  <= {N{1'b0}};
      hb_pend_q <= {(N * FLAG_W) {1'b0}};
    end else if (hb_we_s1) begin
      hb_odd_q[hb_ch_s1] <= hb_emit_s1;
      if (hb_emit_s1) begin
        hb_pend_q[hb_ch_s1*FLAG_W+:FLAG_W] <= {FLAG_W{1'b0}};
      end else begin
        hb_pend_q[hb_ch_s1*FLAG_W+:FLAG_W] <= hb_pend_s1 | hb_flags_s1;
      end
    end
  end

  // fold
  reg [(PAIRS+1)*2*PW-1:0] hb_pre_s2;
  reg hb_vld_s2;
  reg hb_use_s2;
  reg [MCD_HDR_W-1:0] hb_hdr_s2;
  reg [CHFLT_CFG_W-1:0] hb_cfg_s2;
  reg [2*SW-1:0] hb_sample_s2;

  wire hb_keep_s1 = hb_vld_s1 && (!hb_use_s1 || hb_emit_s1);
  wire [MCD_HDR_W-1:0] hb_hdr_out_s1 = (hb_use_s1) ?
      {hb_hdr_s1[MCD_HDR_W-1:FLAG_W], hb_flags_s1 | hb_pend_s1} : hb_hdr_s1;

  genvar pair;
  genvar part;
  generate
    for (part = 0; part < 2; part = part + 1) begin : g_fold_part
      for (pair = 0; pair <= PAIRS; pair = pair + 1) begin : g_fold
        if (pair == PAIRS) begin : g_centre
          wire [SW-1:0] centre = hb_taps_s1[(CENTRE*2+part)*SW+:SW];

          always @(posedge clk) begin
            hb_pre_s2[(pair*2+part)*PW+:PW] <= {centre[SW-1], centre};
          end
        end else begin : g_pair
          wire signed [SW-1:0] outer = hb_taps_s1[(2*pair*2+part)*SW+:SW];
          wire signed [SW-1:0] inner = hb_taps_s1[((TAPS-1-2*pair)*2+part)*SW+:SW];

          always @(posedge clk) begin
            hb_pre_s2[(pair*2+part)*PW+:PW] <= {outer[SW-1], outer} + {inner[SW-1], inner};
          end
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hb_vld_s2 <= 1'b0;
      hb_use_s2 <= 1'b0;
      hb_hdr_s2 <= {MCD_HDR_W{1'b0}};
      hb_cfg_s2 <= {CHFLT_CFG_W{1'b0}};
    end else begin
      hb_vld_s2 <= hb_keep_s1;
      hb_use_s2 <= hb_use_s1;
      hb_hdr_s2 <= hb_hdr_out_s1;
      hb_cfg_s2 <= hb_cfg_s1;
    end
  end

  always @(posedge clk) begin
    hb_sample_s2 <= hb_sample_s1;
  end

  // shift-and-add rows, each the pair sum with its sign bit inverted, or its
  // complement for a negative digit, so that no row needs sign extension
  wire [TERMS*W-1:0] hb_terms_i_s2;
  wire [TERMS*W-1:0] hb_terms_q_s2;

  genvar position;
  generate
    for (part = 0; part < 2; part = part + 1) begin : g_term_part
      wire [TERMS*W-1:0] terms;
      for (pair = 0; pair <= PAIRS; pair = pair + 1) begin : g_term_pair
        wire [PW-1:0] pre = hb_pre_s2[(pair*2+part)*PW+:PW];
        wire [PW-1:0] offset = {!pre[PW-1], pre[PW-2:0]};
        for (position = 0; position < DIGITS; position = position + 1) begin : g_digit
          localparam integer DIGIT = csd_digit(coef(pair), position);
          localparam integer INDEX = term_base(pair) + csd_count(coef(pair), position);
          if (DIGIT != 0) begin : g_row
            localparam integer LOW = (position < DROP) ? DROP - position : 0;
            wire [PW-1:0] field = (((DIGIT < 0) ? ~offset : offset) >> LOW) << LOW;
            // verilator lint_off UNUSEDSIGNAL
            wire [W+DIGITS-1:0] shifted = {{(W + DIGITS - PW) {1'b0}}, field} << position;
            // verilator lint_on UNUSEDSIGNAL

            assign terms[INDEX*W+:W] = shifted[W-1:0];
          end
        end
      end
    end
  endgenerate

  assign hb_terms_i_s2 = g_term_part[0].terms;
  assign hb_terms_q_s2 = g_term_part[1].terms;

  // carry-save trees, with the carry-save rows registered in HB2 and HB3 to
  // keep their five-cycle slot
  localparam integer SAVE_REG = (STAGE >= 2) ? 1 : 0;

  wire hb_vld_s3;
  wire [TAG_W-1:0] hb_tag_s3;
  wire [W-1:0] hb_sum_i_s3;
  wire [W-1:0] hb_sum_q_s3;
  wire hb_unused_vld_s3;
  wire [0:0] hb_unused_tag_s3;

  mcd_chflt_tree #(
      .NUM     (TERMS),
      .W       (W),
      .TAG_W   (TAG_W),
      .ROW_LSB (TERM_LSB),
      .ROW_W   (TERM_W),
      .CONSTANT(TERM_CONSTANT),
      .SPLIT   (0),
      .SAVE_REG(SAVE_REG)
  ) u_tree_i (
      .clk(clk),
      .rst_n(rst_n),
      .in_vld(hb_vld_s2),
      .in_tag({hb_use_s2, hb_hdr_s2, hb_cfg_s2, hb_sample_s2}),
      .in_rows(hb_terms_i_s2),
      .out_vld(hb_vld_s3),
      .out_tag(hb_tag_s3),
      .out_sum(hb_sum_i_s3)
  );

  mcd_chflt_tree #(
      .NUM     (TERMS),
      .W       (W),
      .TAG_W   (1),
      .ROW_LSB (TERM_LSB),
      .ROW_W   (TERM_W),
      .CONSTANT(TERM_CONSTANT),
      .SPLIT   (0),
      .SAVE_REG(SAVE_REG)
  ) u_tree_q (
      .clk(clk),
      .rst_n(rst_n),
      .in_vld(1'b0),
      .in_tag(1'b0),
      .in_rows(hb_terms_q_s2),
      .out_vld(hb_unused_vld_s3),
      .out_tag(hb_unused_tag_s3),
      .out_sum(hb_sum_q_s3)
  );

  // round, saturate, select
  wire hb_use_s3 = hb_tag_s3[TAG_W-1];
  wire [MCD_HDR_W-1:0] hb_hdr_s3 = hb_tag_s3[CHFLT_CFG_W+2*SW+:MCD_HDR_W];
  wire [CHFLT_CFG_W-1:0] hb_cfg_s3 = hb_tag_s3[2*SW+:CHFLT_CFG_W];
  wire [2*SW-1:0] hb_sample_s3 = hb_tag_s3[2*SW-1:0];
  wire [SW-1:0] hb_y_i_s3;
  wire [SW-1:0] hb_y_q_s3;

  mcd_chflt_round #(
      .W(W),
      .FRAC(FRAC),
      .OUT_W(SW)
  ) u_round_i (
      .sum(hb_sum_i_s3),
      .y  (hb_y_i_s3)
  );

  mcd_chflt_round #(
      .W(W),
      .FRAC(FRAC),
      .OUT_W(SW)
  ) u_round_q (
      .sum(hb_sum_q_s3),
      .y  (hb_y_q_s3)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hb_out_vld <= 1'b0;
      hb_out_hdr <= {MCD_HDR_W{1'b0}};
      hb_out_cfg <= {CHFLT_CFG_W{1'b0}};
    end else begin
      hb_out_vld <= hb_vld_s3;
      hb_out_hdr <= hb_hdr_s3;
      hb_out_cfg <= hb_cfg_s3;
    end
  end

  always @(posedge clk) begin
    hb_out_i <= hb_use_s3 ? hb_y_i_s3 : hb_sample_s3[SW-1:0];
    hb_out_q <= hb_use_s3 ? hb_y_q_s3 : hb_sample_s3[2*SW-1:SW];
  end

endmodule
