module mcd_eq #(
    parameter integer NUM_CHANNELS = 8
) (
    clk,
    rst_n,
    mf_vld,
    mf_hdr,
    mf_i,
    mf_q,
    ctl_eq,
    ctl_agc,
    ctl_hb,
    ctl_sps,
    ctl_mod,
    car_fb_vld,
    car_fb_ch,
    car_fb_sym,
    car_fb_err_i,
    car_fb_err_q,
    car_fb_track,
    car_fb_rcnt,
    eq_vld,
    eq_hdr,
    eq_i,
    eq_q,
    eq_mf_i,
    eq_mf_q
);

  `include "mcd_defs.vh"
  `include "mcd_regs.vh"
  `include "mcd_eq_defs.vh"

  input wire clk;
  input wire rst_n;

  input wire mf_vld;
  input wire [MCD_HDR_W-1:0] mf_hdr;
  input wire [MCD_SW-1:0] mf_i;
  input wire [MCD_SW-1:0] mf_q;

  input wire [NUM_CHANNELS*MCD_REG_W-1:0] ctl_eq;
  input wire [NUM_CHANNELS*MCD_REG_W-1:0] ctl_agc;
  input wire [NUM_CHANNELS*MCD_HB_W-1:0] ctl_hb;
  // only the integer part and the bin of SPS matter here
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [NUM_CHANNELS*MCD_SPS_W-1:0] ctl_sps;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [NUM_CHANNELS*MCD_MOD_W-1:0] ctl_mod;

  input wire car_fb_vld;
  // channel bits above the build's channel count are never set
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [MCD_CH_W-1:0] car_fb_ch;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [MCD_FB_SYM_W-1:0] car_fb_sym;
  input wire [MCD_SW-1:0] car_fb_err_i;
  input wire [MCD_SW-1:0] car_fb_err_q;
  input wire car_fb_track;
  input wire [MCD_RCNT_W-1:0] car_fb_rcnt;

  output wire eq_vld;
  output wire [MCD_HDR_W-1:0] eq_hdr;
  output wire [MCD_SW-1:0] eq_i;
  output wire [MCD_SW-1:0] eq_q;
  output wire [MCD_SW-1:0] eq_mf_i;
  output wire [MCD_SW-1:0] eq_mf_q;

  localparam integer N = NUM_CHANNELS;
  localparam integer CH_AW = (N > 1) ? $clog2(N) : 1;
  localparam integer SLOT_AW = CH_AW + MCD_EQ_SLOT_W;
  localparam integer XW = MCD_EQ_XW;
  localparam integer VW = MCD_EQ_VW;
  localparam integer CX_W = 2 * VW;
  localparam integer LINE_W = MCD_EQ_LINE * CX_W;
  localparam integer LANE_CX_W = MCD_EQ_LANES * CX_W;
  localparam integer TAP_CX_W = 2 * MCD_EQ_TAP_W;
  localparam integer TAPS_W = MCD_EQ_TAPS * TAP_CX_W;
  localparam integer CTX_W = LINE_W + TAPS_W + MCD_EQ_PEND_W;
  localparam integer WU = MCD_EQ_TAP_USE_W;
  localparam integer MUL_W = MCD_SW + MCD_EQ_MANT_W + 2;
  localparam integer MANT_DROP = MCD_EQ_GAIN_FRAC - MCD_EQ_MANT_W;
  localparam integer PROD_W = MUL_W + MANT_DROP;
  localparam integer GSUM_W = MCD_EQ_GAIN_W + 2;
  localparam integer TSUM_W = MCD_EQ_GRAD_W + 1;
  localparam integer STEP2_W = MCD_EQ_STEP2_W;
  localparam integer MULT_IN_W = 3 * VW + 3 * WU + 3;
  localparam integer KEPT_W = 2 * MCD_EQ_KEPT_W;
  localparam integer OUT_STAGES = MCD_EQ_LATENCY;
  localparam integer GCTX_CFG_LSB = MCD_EQ_GAIN_W + MCD_FB_SYM_W + MCD_EQ_AGE_W;
  localparam integer GCTX_W = GCTX_CFG_LSB + MCD_EQ_CFG_W;
  localparam signed [PROD_W-1:0] PROD_ONE = 1;
  localparam signed [XW:0] V_HALF = 1 <<< (MCD_EQ_V_SHIFT - 1);
  localparam [MCD_EQ_AGE_W-1:0] AGE_MAX = 1 << MCD_EQ_HOLD_MAX_LOG2;
  localparam integer CTL_CFG_W = MCD_EQ_CFG_SEED_BIN_LSB;
  localparam integer BIN_W = MCD_EQ_SEED_BIN_W;
  localparam integer SPS_INT_LSB = MCD_SPS_W - 3;
  localparam integer SPS_BIN_LSB = SPS_INT_LSB - BIN_W;
  localparam integer SEED_ROW_W = MCD_EQ_TAPS * MCD_EQ_TAP_W;

  `include "mcd_eq_seed.vh"

  // header fields
  wire [CH_AW-1:0] eq_idx_s0 = mf_hdr[MCD_HDR_CH_LSB+:CH_AW];
  wire eq_ontime_s0 = mf_hdr[MCD_HDR_ONTIME];
  wire eq_tok_s0 = mf_hdr[MCD_HDR_TOK];

  // committed configuration of the item's channel, used when it carries tok
  wire [CTL_CFG_W-1:0] eq_ctl_cfg_s0 = {
    ctl_eq[eq_idx_s0*32+MCD_EQ_FREEZE],
    ctl_eq[eq_idx_s0*32+MCD_EQ_LMS_MU_LSB+:MCD_EQ_STEP_W],
    ctl_eq[eq_idx_s0*32+MCD_EQ_CMA_MU_LSB+:MCD_EQ_STEP_W],
    ctl_agc[eq_idx_s0*32+MCD_AGC_RATE_LSB+:4],
    ctl_agc[eq_idx_s0*32+MCD_AGC_TARGET_LSB+:16]
  };

  // an 8PSK droop channel starts from the taps of its SPS bin
  wire [MCD_HB_W-1:0] eq_ctl_hb_s0 = ctl_hb[eq_idx_s0*MCD_HB_W+:MCD_HB_W];
  wire [2:0] eq_ctl_sps_int_s0 = ctl_sps[eq_idx_s0*MCD_SPS_W+SPS_INT_LSB+:3];
  wire eq_ctl_8psk_s0 = ctl_mod[eq_idx_s0*MCD_MOD_W+:MCD_MOD_W] == MCD_MOD_8PSK;
  wire eq_ctl_droop_s0 = (eq_ctl_hb_s0 == {MCD_HB_W{1'b0}}) && (eq_ctl_sps_int_s0 == 3'd1);
  wire [BIN_W-1:0] eq_ctl_bin_s0 = ctl_sps[eq_idx_s0*MCD_SPS_W+SPS_BIN_LSB+:BIN_W];

  // restart counts advance as a flushing item enters
  reg [N*MCD_RCNT_W-1:0] eq_rcnt;
  wire eq_flush_s0 = mf_hdr[MCD_HDR_FLUSH];
  wire [MCD_RCNT_W-1:0] eq_rcnt_s0 =
      eq_rcnt[eq_idx_s0*MCD_RCNT_W+:MCD_RCNT_W] + {{(MCD_RCNT_W - 1) {1'b0}}, eq_flush_s0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_rcnt <= {N * MCD_RCNT_W{1'b0}};
    end else if (mf_vld && eq_flush_s0) begin
      eq_rcnt[eq_idx_s0*MCD_RCNT_W+:MCD_RCNT_W] <= eq_rcnt_s0;
    end
  end

  reg [4*MCD_RCNT_W-1:0] eq_rcnt_pipe;

  always @(posedge clk) begin
    eq_rcnt_pipe <= {eq_rcnt_pipe[3*MCD_RCNT_W-1:0], eq_rcnt_s0};
  end

  wire [MCD_RCNT_W-1:0] eq_rcnt_s4 = eq_rcnt_pipe[3*MCD_RCNT_W+:MCD_RCNT_W];

  // valid and header pipe to the output
  reg [OUT_STAGES:1] eq_vld_pipe;
  reg [OUT_STAGES*MCD_HDR_W-1:0] eq_hdr_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_vld_pipe <= {OUT_STAGES{1'b0}};
    end else begin
      eq_vld_pipe <= {eq_vld_pipe[OUT_STAGES-1:1], mf_vld};
    end
  end

  always @(posedge clk) begin
    eq_hdr_pipe <= {eq_hdr_pipe[(OUT_STAGES-1)*MCD_HDR_W-1:0], mf_hdr};
  end

  wire eq_vld_s1 = eq_vld_pipe[1];
  wire eq_vld_s3 = eq_vld_pipe[3];
  wire eq_vld_s4 = eq_vld_pipe[4];
  wire eq_vld_s5 = eq_vld_pipe[5];
  wire [MCD_HDR_W-1:0] eq_hdr_s1 = eq_hdr_pipe[0*MCD_HDR_W+:MCD_HDR_W];
  wire [MCD_HDR_W-1:0] eq_hdr_s3 = eq_hdr_pipe[2*MCD_HDR_W+:MCD_HDR_W];
  wire [MCD_HDR_W-1:0] eq_hdr_s4 = eq_hdr_pipe[3*MCD_HDR_W+:MCD_HDR_W];
  wire [MCD_HDR_W-1:0] eq_hdr_s5 = eq_hdr_pipe[4*MCD_HDR_W+:MCD_HDR_W];
  wire [CH_AW-1:0] eq_idx_s1 = eq_hdr_s1[MCD_HDR_CH_LSB+:CH_AW];
  wire [CH_AW-1:0] eq_idx_s3 = eq_hdr_s3[MCD_HDR_CH_LSB+:CH_AW];
  wire [CH_AW-1:0] eq_idx_s5 = eq_hdr_s5[MCD_HDR_CH_LSB+:CH_AW];
  wire eq_ontime_s1 = eq_hdr_s1[MCD_HDR_ONTIME];
  wire eq_flush_s1 = eq_hdr_s1[MCD_HDR_FLUSH];
  wire eq_tok_s1 = eq_hdr_s1[MCD_HDR_TOK];
  wire eq_ontime_s3 = eq_hdr_s3[MCD_HDR_ONTIME];
  wire eq_flush_s3 = eq_hdr_s3[MCD_HDR_FLUSH];
  wire eq_ontime_s4 = eq_hdr_s4[MCD_HDR_ONTIME];
  wire eq_flush_s4 = eq_hdr_s4[MCD_HDR_FLUSH];
  wire eq_ontime_s5 = eq_hdr_s5[MCD_HDR_ONTIME];

  // gain context and agc error banks, not read where a flush replaces the word
  wire [GCTX_W-1:0] eq_gctx_rdata_s1;
  wire [GCTX_W-1:0] eq_gctx_wdata_s1;
  wire [MCD_EQ_AGC_ERR_W-1:0] eq_agc_err_rdata_s1;
  wire eq_gctx_re_s0 = mf_vld & ~(eq_flush_s0 & eq_tok_s0);
  wire eq_agc_err_re_s0 = mf_vld & eq_ontime_s0 & ~eq_flush_s0;
  wire eq_agc_err_we_s5;
  wire [MCD_EQ_AGC_ERR_W-1:0] eq_agc_err_wdata_s5;

  mcd_ram_1r1w #(
      .DW(GCTX_W),
      .DEPTH(N)
  ) u_gctx_ram (
      .clk(clk),
      .we(eq_vld_s1),
      .waddr(eq_idx_s1),
      .wdata(eq_gctx_wdata_s1),
      .re(eq_gctx_re_s0),
      .raddr(eq_idx_s0),
      .rdata(eq_gctx_rdata_s1)
  );

  mcd_ram_1r1w #(
      .DW(MCD_EQ_AGC_ERR_W),
      .DEPTH(N)
  ) u_agc_err_ram (
      .clk(clk),
      .we(eq_agc_err_we_s5),
      .waddr(eq_idx_s5),
      .wdata(eq_agc_err_wdata_s5),
      .re(eq_agc_err_re_s0),
      .raddr(eq_idx_s0),
      .rdata(eq_agc_err_rdata_s1)
  );

  // stage 1: gain update
  reg [MCD_SW-1:0] eq_mf_i_s1;
  reg [MCD_SW-1:0] eq_mf_q_s1;
  reg [CTL_CFG_W-1:0] eq_ctl_cfg_s1;
  reg eq_ctl_seed_s1;
  reg [BIN_W-1:0] eq_ctl_bin_s1;

  always @(posedge clk) begin
    eq_mf_i_s1 <= mf_i;
    eq_mf_q_s1 <= mf_q;
    eq_ctl_cfg_s1 <= eq_ctl_cfg_s0;
    eq_ctl_seed_s1 <= eq_ctl_8psk_s0 & eq_ctl_droop_s0;
    eq_ctl_bin_s1 <= eq_ctl_bin_s0;
  end

  // the active configuration lives in the gain context
  wire [MCD_EQ_CFG_W-1:0] eq_cfg_s1 =
      eq_tok_s1 ? {eq_ctl_seed_s1, eq_ctl_bin_s1, eq_ctl_cfg_s1} :
      eq_gctx_rdata_s1[GCTX_CFG_LSB+:MCD_EQ_CFG_W];

  wire [MCD_EQ_GAIN_W-1:0] eq_gain_old_s1 =
      eq_flush_s1 ? MCD_EQ_GAIN_INIT : eq_gctx_rdata_s1[MCD_EQ_GAIN_W-1:0];
  wire [MCD_FB_SYM_W-1:0] eq_sym_s1 =
      eq_flush_s1 ? {MCD_FB_SYM_W{1'b0}} : eq_gctx_rdata_s1[MCD_EQ_GAIN_W+:MCD_FB_SYM_W];
  wire [MCD_EQ_AGE_W-1:0] eq_age_s1 =
      eq_flush_s1 ? {MCD_EQ_AGE_W{1'b0}} :
      eq_gctx_rdata_s1[MCD_EQ_GAIN_W+MCD_FB_SYM_W+:MCD_EQ_AGE_W];
  wire [3:0] eq_rate_s1 = eq_cfg_s1[MCD_EQ_CFG_RATE_LSB+:4];
  wire signed [MCD_EQ_AGC_ERR_W-1:0] eq_agc_step_s1 = $signed(eq_agc_err_rdata_s1) >>> eq_rate_s1;
  wire signed [GSUM_W-1:0] eq_gain_sum_s1 = $signed(
      {2'b00, eq_gain_old_s1}
  ) + {{(GSUM_W - MCD_EQ_AGC_ERR_W) {eq_agc_step_s1[MCD_EQ_AGC_ERR_W-1]}}, eq_agc_step_s1};
  wire eq_gain_low_s1 = eq_gain_sum_s1[GSUM_W-1];
  wire eq_gain_high_s1 = ~eq_gain_sum_s1[GSUM_W-1] & eq_gain_sum_s1[MCD_EQ_GAIN_W];
  wire [MCD_EQ_GAIN_W-1:0] eq_gain_clamp_s1 =
      eq_gain_low_s1 ? {MCD_EQ_GAIN_W{1'b0}} :
      eq_gain_high_s1 ? MCD_EQ_GAIN_MAX : eq_gain_sum_s1[MCD_EQ_GAIN_W-1:0];
  wire eq_agc_upd_s1 = eq_ontime_s1 && (eq_age_s1 != {MCD_EQ_AGE_W{1'b0}});
  wire [MCD_EQ_GAIN_W-1:0] eq_gain_s1 = eq_agc_upd_s1 ? eq_gain_clamp_s1 : eq_gain_old_s1;
  wire [MCD_FB_SYM_W-1:0] eq_sym_next_s1 = eq_ontime_s1 ? eq_sym_s1 + 1'b1 : eq_sym_s1;
  wire [MCD_EQ_AGE_W-1:0] eq_age_next_s1 =
      (eq_ontime_s1 && (eq_age_s1 != AGE_MAX)) ? eq_age_s1 + 1'b1 : eq_age_s1;

  // adaptation waits about one agc time constant after a flush
  wire [4:0] eq_hold_log2_s1 = {1'b0, eq_rate_s1} + MCD_EQ_HOLD_RATE_OFFSET[4:0];
  wire [MCD_EQ_AGE_W-1:0] eq_hold_len_s1 =
      (eq_hold_log2_s1 > MCD_EQ_HOLD_MAX_LOG2[4:0]) ? AGE_MAX : {{(MCD_EQ_AGE_W-1){1'b0}}, 1'b1} << eq_hold_log2_s1;
  wire eq_due_s1 = eq_age_s1 >= MCD_FB_DELAY[MCD_EQ_AGE_W-1:0];
  wire eq_hold_done_s1 = eq_age_s1 >= eq_hold_len_s1;

  assign eq_gctx_wdata_s1 = {eq_cfg_s1, eq_age_next_s1, eq_sym_next_s1, eq_gain_s1};

  // stage 2: gain multiply, by the upper bits of the mantissa only
  reg [MCD_SW-1:0] eq_mf_i_s2;
  reg [MCD_SW-1:0] eq_mf_q_s2;
  reg [MCD_EQ_GAIN_EXP_W+MCD_EQ_MANT_W-1:0] eq_gain_s2;
  reg [MCD_EQ_CFG_W-1:0] eq_cfg_s2;
  reg [MCD_FB_SYM_W-1:0] eq_sym_s2;
  reg eq_due_s2;
  reg eq_hold_done_s2;

  always @(posedge clk) begin
    eq_mf_i_s2 <= eq_mf_i_s1;
    eq_mf_q_s2 <= eq_mf_q_s1;
    eq_gain_s2 <= eq_gain_s1[MCD_EQ_GAIN_W-1-:MCD_EQ_GAIN_EXP_W+MCD_EQ_MANT_W];
    eq_cfg_s2 <= eq_cfg_s1;
    eq_sym_s2 <= eq_sym_s1;
    eq_due_s2 <= eq_due_s1;
    eq_hold_done_s2 <= eq_hold_done_s1;
  end

  wire signed [MCD_EQ_MANT_W+1:0] eq_mant_s2 = {1'b0, 1'b1, eq_gain_s2[MCD_EQ_MANT_W-1:0]};
  wire [MUL_W-1:0] eq_mul_i_s2;
  wire [MUL_W-1:0] eq_mul_q_s2;

  mcd_mul_booth #(
      .A_W  (MCD_SW),
      .B_W  (MCD_EQ_MANT_W + 2),
      .OUT_W(MUL_W)
  ) u_mul_gain_i (
      .a   (eq_mf_i_s2),
      .b   (eq_mant_s2),
      .prod(eq_mul_i_s2)
  );

  mcd_mul_booth #(
      .A_W  (MCD_SW),
      .B_W  (MCD_EQ_MANT_W + 2),
      .OUT_W(MUL_W)
  ) u_mul_gain_q (
      .a   (eq_mf_q_s2),
      .b   (eq_mant_s2),
      .prod(eq_mul_q_s2)
  );

  // stage 3: exponent shift, rounding and saturation
  reg signed [MUL_W-1:0] eq_mul_i_s3;
  reg signed [MUL_W-1:0] eq_mul_q_s3;
  reg [MCD_EQ_GAIN_EXP_W-1:0] eq_exp_s3;
  reg [MCD_EQ_CFG_W-1:0] eq_cfg_s3;
  reg [MCD_FB_SYM_W-1:0] eq_sym_s3;
  reg eq_due_s3;
  reg eq_hold_done_s3;

  always @(posedge clk) begin
    eq_mul_i_s3 <= eq_mul_i_s2;
    eq_mul_q_s3 <= eq_mul_q_s2;
    eq_exp_s3 <= eq_gain_s2[MCD_EQ_MANT_W+:MCD_EQ_GAIN_EXP_W];
    eq_cfg_s3 <= eq_cfg_s2;
    eq_sym_s3 <= eq_sym_s2;
    eq_due_s3 <= eq_due_s2;
    eq_hold_done_s3 <= eq_hold_done_s2;
  end

  // shifting by one less than the full amount and then halving the incremented
  // value rounds half up without a wide adder after the shifter
  localparam integer AGC_SHIFT_M1 = MCD_EQ_AGC_SHIFT - 1;
  wire [4:0] eq_shift_s3 = AGC_SHIFT_M1[4:0] - {1'b0, eq_exp_s3};
  wire signed [PROD_W-1:0] eq_prod_i_s3 = {eq_mul_i_s3, {MANT_DROP{1'b0}}};
  wire signed [PROD_W-1:0] eq_prod_q_s3 = {eq_mul_q_s3, {MANT_DROP{1'b0}}};
  wire signed [PROD_W-1:0] eq_half_i_s3 = (eq_prod_i_s3 >>> eq_shift_s3) + PROD_ONE;
  wire signed [PROD_W-1:0] eq_half_q_s3 = (eq_prod_q_s3 >>> eq_shift_s3) + PROD_ONE;
  wire signed [PROD_W-1:0] eq_rnd_i_s3 = eq_half_i_s3 >>> 1;
  wire signed [PROD_W-1:0] eq_rnd_q_s3 = eq_half_q_s3 >>> 1;
  wire [XW-1:0] eq_x_i_s3;
  wire [XW-1:0] eq_x_q_s3;

  mcd_eq_sat #(
      .IW(PROD_W),
      .OW(XW)
  ) u_sat_x_i (
      .sat_in (eq_rnd_i_s3),
      .sat_out(eq_x_i_s3)
  );

  mcd_eq_sat #(
      .IW(PROD_W),
      .OW(XW)
  ) u_sat_x_q (
      .sat_in (eq_rnd_q_s3),
      .sat_out(eq_x_q_s3)
  );

  // slot banks, read only for the items that judge a feedback word
  wire [MCD_EQ_FB_W-1:0] eq_fb_rdata_s4;
  wire [MCD_EQ_ECODE_W-1:0] eq_cma_rdata_s4;
  wire eq_slot_re_s3 = eq_vld_s3 & eq_ontime_s3 & ~eq_flush_s3 & eq_due_s3;
  wire [SLOT_AW-1:0] eq_slot_raddr_s3 = {eq_idx_s3, eq_sym_s3[MCD_EQ_SLOT_W-1:0]};

  reg eq_fb_vld_r;
  reg [CH_AW-1:0] eq_fb_ch_r;
  reg [MCD_FB_SYM_W-1:0] eq_fb_sym_r;
  reg [MCD_SW-1:0] eq_fb_err_i_r;
  reg [MCD_SW-1:0] eq_fb_err_q_r;
  reg eq_fb_track_r;
  reg [MCD_RCNT_W-1:0] eq_fb_rcnt_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_fb_vld_r <= 1'b0;
    end else begin
      eq_fb_vld_r <= car_fb_vld;
    end
  end

  always @(posedge clk) begin
    eq_fb_ch_r <= car_fb_ch[CH_AW-1:0];
    eq_fb_sym_r <= car_fb_sym;
    eq_fb_err_i_r <= car_fb_err_i;
    eq_fb_err_q_r <= car_fb_err_q;
    eq_fb_track_r <= car_fb_track;
    eq_fb_rcnt_r <= car_fb_rcnt;
  end

  // the slots keep only the quantized error
  wire [MCD_EQ_QW-1:0] eq_fb_code_i;
  wire [MCD_EQ_QW-1:0] eq_fb_code_q;

  mcd_eq_quant #(
      .IW(MCD_SW)
  ) u_quant_fb_i (
      .quant_in  (eq_fb_err_i_r),
      .quant_code(eq_fb_code_i)
  );

  mcd_eq_quant #(
      .IW(MCD_SW)
  ) u_quant_fb_q (
      .quant_in  (eq_fb_err_q_r),
      .quant_code(eq_fb_code_q)
  );

  wire [SLOT_AW-1:0] eq_fb_waddr = {eq_fb_ch_r, eq_fb_sym_r[MCD_EQ_SLOT_W-1:0]};
  wire [MCD_EQ_FB_W-1:0] eq_fb_wdata = {
    eq_fb_sym_r, eq_fb_rcnt_r, eq_fb_track_r, eq_fb_code_q, eq_fb_code_i
  };
  wire eq_cma_we;
  wire [SLOT_AW-1:0] eq_cma_waddr;
  wire [MCD_EQ_ECODE_W-1:0] eq_cma_wdata;

  mcd_ram_1r1w #(
      .DW(MCD_EQ_FB_W),
      .DEPTH(MCD_EQ_SLOTS * N)
  ) u_fb_ram (
      .clk(clk),
      .we(eq_fb_vld_r),
      .waddr(eq_fb_waddr),
      .wdata(eq_fb_wdata),
      .re(eq_slot_re_s3),
      .raddr(eq_slot_raddr_s3),
      .rdata(eq_fb_rdata_s4)
  );

  mcd_ram_1r1w #(
      .DW(MCD_EQ_ECODE_W),
      .DEPTH(MCD_EQ_SLOTS * N)
  ) u_cma_ram (
      .clk(clk),
      .we(eq_cma_we),
      .waddr(eq_cma_waddr),
      .wdata(eq_cma_wdata),
      .re(eq_slot_re_s3),
      .raddr(eq_slot_raddr_s3),
      .rdata(eq_cma_rdata_s4)
  );

  // stage 4: rounding to v, detector and the feedback word
  reg [XW-1:0] eq_x_i_s4;
  reg [XW-1:0] eq_x_q_s4;
  reg [MCD_EQ_CFG_W-1:0] eq_cfg_s4;
  reg [MCD_FB_SYM_W-1:0] eq_sym_s4;
  reg eq_due_s4;
  reg eq_hold_done_s4;

  always @(posedge clk) begin
    eq_x_i_s4 <= eq_x_i_s3;
    eq_x_q_s4 <= eq_x_q_s3;
    eq_cfg_s4 <= eq_cfg_s3;
    eq_sym_s4 <= eq_sym_s3;
    eq_due_s4 <= eq_due_s3;
    eq_hold_done_s4 <= eq_hold_done_s3;
  end

  wire signed [XW:0] eq_v_sum_i_s4 = $signed({eq_x_i_s4[XW-1], eq_x_i_s4}) + V_HALF;
  wire signed [XW:0] eq_v_sum_q_s4 = $signed({eq_x_q_s4[XW-1], eq_x_q_s4}) + V_HALF;
  wire signed [XW:0] eq_v_shift_i_s4 = eq_v_sum_i_s4 >>> MCD_EQ_V_SHIFT;
  wire signed [XW:0] eq_v_shift_q_s4 = eq_v_sum_q_s4 >>> MCD_EQ_V_SHIFT;
  wire [VW-1:0] eq_v_i_s4;
  wire [VW-1:0] eq_v_q_s4;

  mcd_eq_sat #(
      .IW(XW + 1),
      .OW(VW)
  ) u_sat_v_i (
      .sat_in (eq_v_shift_i_s4),
      .sat_out(eq_v_i_s4)
  );

  mcd_eq_sat #(
      .IW(XW + 1),
      .OW(VW)
  ) u_sat_v_q (
      .sat_in (eq_v_shift_q_s4),
      .sat_out(eq_v_q_s4)
  );

  wire [CX_W-1:0] eq_v_s4 = {eq_v_q_s4, eq_v_i_s4};

  wire [XW:0] eq_abs_i_s4 = eq_x_i_s4[XW-1] ? -{eq_x_i_s4[XW-1], eq_x_i_s4} : {1'b0, eq_x_i_s4};
  wire [XW:0] eq_abs_q_s4 = eq_x_q_s4[XW-1] ? -{eq_x_q_s4[XW-1], eq_x_q_s4} : {1'b0, eq_x_q_s4};
  wire eq_i_larger_s4 = eq_abs_i_s4 > eq_abs_q_s4;
  wire [XW:0] eq_abs_max_s4 = eq_i_larger_s4 ? eq_abs_i_s4 : eq_abs_q_s4;
  wire [XW:0] eq_abs_min_s4 = eq_i_larger_s4 ? eq_abs_q_s4 : eq_abs_i_s4;

  // stage 5: detector output and agc error
  reg [XW:0] eq_abs_max_s5;
  reg [XW:0] eq_abs_min_s5;
  reg [15:0] eq_target_s5;

  always @(posedge clk) begin
    eq_abs_max_s5 <= eq_abs_max_s4;
    eq_abs_min_s5 <= eq_abs_min_s4;
    eq_target_s5  <= eq_cfg_s4[MCD_EQ_CFG_TARGET_LSB+:16];
  end

  wire [MCD_EQ_DET_W-1:0] eq_det_s5 = eq_abs_max_s5 + (eq_abs_min_s5 >> 1);

  assign eq_agc_err_we_s5 = eq_vld_s5 & eq_ontime_s5;
  assign eq_agc_err_wdata_s5 = {2'b00, eq_target_s5} - {1'b0, eq_det_s5};

  // judge the feedback word of symbol k - 4
  wire [MCD_EQ_ECODE_W-1:0] eq_fb_code_s4 = eq_fb_rdata_s4[0+:MCD_EQ_ECODE_W];
  wire eq_track_s4 = eq_fb_rdata_s4[MCD_EQ_FB_TRACK];
  wire [MCD_RCNT_W-1:0] eq_fb_rcnt_s4 = eq_fb_rdata_s4[MCD_EQ_FB_RCNT_LSB+:MCD_RCNT_W];
  wire [MCD_FB_SYM_W-1:0] eq_fb_tag_s4 = eq_fb_rdata_s4[MCD_EQ_FB_TAG_LSB+:MCD_FB_SYM_W];
  wire eq_fb_due_s4 = eq_vld_s4 & eq_ontime_s4 & ~eq_flush_s4 & eq_due_s4;
  wire eq_fb_match_s4 = eq_fb_rcnt_s4 == eq_rcnt_s4;
  wire [MCD_FB_SYM_W-1:0] eq_fb_want_s4 = eq_sym_s4 - MCD_FB_DELAY[MCD_FB_SYM_W-1:0];
  wire eq_fb_tag_ok_s4 = eq_fb_tag_s4 == eq_fb_want_s4;

  // a word of another restart is dropped, one with the wrong symbol is
  // skipped and reported by the checker
  wire eq_upd_ontime_s4 = eq_fb_due_s4 & eq_fb_match_s4 & eq_fb_tag_ok_s4 & eq_hold_done_s4 &
      ~eq_cfg_s4[MCD_EQ_CFG_FREEZE];
  wire [MCD_EQ_ECODE_W-1:0] eq_code_ontime_s4 = eq_track_s4 ? eq_fb_code_s4 : eq_cma_rdata_s4;
  wire [MCD_EQ_STEP_W-1:0] eq_step_s4 =
      eq_track_s4 ? eq_cfg_s4[MCD_EQ_CFG_LMS_LSB+:MCD_EQ_STEP_W] :
      eq_cfg_s4[MCD_EQ_CFG_CMA_LSB+:MCD_EQ_STEP_W];
  wire [MCD_EQ_SHIFT_W-1:0] eq_shift_ontime_s4 =
      {1'b0, eq_step_s4} + MCD_EQ_STEP_BIAS[MCD_EQ_SHIFT_W-1:0];

  // slot data is unknown until written, so an update that is not made carries zero
  wire [MCD_EQ_PEND_W-1:0] eq_pend_s4 = {
    eq_upd_ontime_s4,
    eq_upd_ontime_s4 ? eq_shift_ontime_s4 : {MCD_EQ_SHIFT_W{1'b0}},
    eq_upd_ontime_s4 ? eq_code_ontime_s4 : {MCD_EQ_ECODE_W{1'b0}}
  };

  // update of the on-time item to the context stage
  reg [MCD_EQ_PEND_W-1:0] eq_pend_s5;
  reg [MCD_EQ_PEND_W-1:0] eq_pend_s6;
  reg [MCD_EQ_PEND_W-1:0] eq_pend_s7;
  reg [MCD_EQ_PEND_W-1:0] eq_pend_s8;
  reg [CX_W-1:0] eq_v_s5;
  reg [CX_W-1:0] eq_v_s6;
  reg [CX_W-1:0] eq_v_s7;
  reg [CX_W-1:0] eq_v_s8;
  reg [BIN_W:0] eq_seed_s5;
  reg [BIN_W:0] eq_seed_s6;
  reg [BIN_W:0] eq_seed_s7;

  always @(posedge clk) begin
    eq_seed_s5 <= eq_cfg_s4[MCD_EQ_CFG_SEED_BIN_LSB+:BIN_W+1];
    eq_seed_s6 <= eq_seed_s5;
    eq_seed_s7 <= eq_seed_s6;
    eq_pend_s5 <= eq_pend_s4;
    eq_pend_s6 <= eq_pend_s5;
    eq_pend_s7 <= eq_pend_s6;
    eq_pend_s8 <= eq_pend_s7;
    eq_v_s5 <= eq_v_s4;
    eq_v_s6 <= eq_v_s5;
    eq_v_s7 <= eq_v_s6;
    eq_v_s8 <= eq_v_s7;
  end

  wire eq_vld_s6 = eq_vld_pipe[6];
  wire eq_vld_s7 = eq_vld_pipe[7];
  wire eq_vld_s8 = eq_vld_pipe[8];
  wire [MCD_HDR_W-1:0] eq_hdr_s7 = eq_hdr_pipe[6*MCD_HDR_W+:MCD_HDR_W];
  wire [MCD_HDR_W-1:0] eq_hdr_s8 = eq_hdr_pipe[7*MCD_HDR_W+:MCD_HDR_W];
  wire [CH_AW-1:0] eq_idx_s6 = eq_hdr_pipe[5*MCD_HDR_W+MCD_HDR_CH_LSB+:CH_AW];
  wire eq_flush_s6 = eq_hdr_pipe[5*MCD_HDR_W+MCD_HDR_FLUSH];
  wire [CH_AW-1:0] eq_idx_s8 = eq_hdr_s8[MCD_HDR_CH_LSB+:CH_AW];
  wire eq_flush_s7 = eq_hdr_s7[MCD_HDR_FLUSH];
  wire eq_ontime_s7 = eq_hdr_s7[MCD_HDR_ONTIME];
  wire eq_ontime_s8 = eq_hdr_s8[MCD_HDR_ONTIME];

  // channel context: delay line, taps and the pending half update in one
  // bank, read at stage 6 and written at stage 8
  wire [CTX_W-1:0] eq_ctx_rdata_s7;
  wire [CTX_W-1:0] eq_ctx_wdata_s8;
  wire [TAPS_W-1:0] eq_taps_init;

  // the next item of a channel can read in the cycle of the write, so that
  // read is suppressed and the written word is forwarded
  wire eq_ctx_hit_s6 = eq_vld_s8 && (eq_idx_s8 == eq_idx_s6);
  wire eq_ctx_re_s6 = eq_vld_s6 & ~eq_flush_s6 & ~eq_ctx_hit_s6;
  reg eq_ctx_hit_s7;
  reg [CTX_W-1:0] eq_ctx_fwd_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_ctx_hit_s7 <= 1'b0;
    end else begin
      eq_ctx_hit_s7 <= eq_ctx_hit_s6;
    end
  end

  always @(posedge clk) begin
    eq_ctx_fwd_s7 <= eq_ctx_wdata_s8;
  end

  mcd_ram_1r1w #(
      .DW(CTX_W),
      .DEPTH(N)
  ) u_ctx_ram (
      .clk(clk),
      .we(eq_vld_s8),
      .waddr(eq_idx_s8),
      .wdata(eq_ctx_wdata_s8),
      .re(eq_ctx_re_s6),
      .raddr(eq_idx_s6),
      .rdata(eq_ctx_rdata_s7)
  );

  wire [CTX_W-1:0] eq_ctx_s7 = eq_ctx_hit_s7 ? eq_ctx_fwd_s7 : eq_ctx_rdata_s7;
  wire [LINE_W-1:0] eq_line_old_s7 = eq_flush_s7 ? {LINE_W{1'b0}} : eq_ctx_s7[0+:LINE_W];
  wire [TAPS_W-1:0] eq_taps_old_s7 = eq_flush_s7 ? eq_taps_init : eq_ctx_s7[LINE_W+:TAPS_W];
  wire [MCD_EQ_PEND_W-1:0] eq_pend_ctx_s7 = eq_ctx_s7[LINE_W+TAPS_W+:MCD_EQ_PEND_W];

  // the item after an on-time item makes the second half of its update
  wire eq_upd_s7 = eq_ontime_s7 ? eq_pend_s7[MCD_EQ_PEND_VALID] :
      eq_vld_s7 & eq_pend_ctx_s7[MCD_EQ_PEND_VALID];
  wire [MCD_EQ_ECODE_W-1:0] eq_code_s7 = eq_ontime_s7 ? eq_pend_s7[0+:MCD_EQ_ECODE_W] :
      (eq_upd_s7 ? eq_pend_ctx_s7[0+:MCD_EQ_ECODE_W] : {MCD_EQ_ECODE_W{1'b0}});
  wire [MCD_EQ_SHIFT_W-1:0] eq_shift_s7 = eq_ontime_s7 ?
      eq_pend_s7[MCD_EQ_PEND_SHIFT_LSB+:MCD_EQ_SHIFT_W] :
      eq_pend_ctx_s7[MCD_EQ_PEND_SHIFT_LSB+:MCD_EQ_SHIFT_W];
  reg eq_upd_s8;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_upd_s8 <= 1'b0;
    end else begin
      eq_upd_s8 <= eq_upd_s7;
    end
  end

  // filter window of the lanes: positions 0 to 5 on time, 5 to 9 otherwise
  wire [LANE_CX_W-1:0] eq_win_ontime_s7 = {eq_line_old_s7[0+:(MCD_EQ_LANES-1)*CX_W], eq_v_s7};
  wire [LANE_CX_W-1:0] eq_win_half_s7 = {
    {CX_W{1'b0}}, eq_line_old_s7[(MCD_EQ_FIR_HALF_POS-1)*CX_W+:(MCD_EQ_LANES-1)*CX_W]
  };
  wire [LANE_CX_W-1:0] eq_win_s7 = eq_ontime_s7 ? eq_win_ontime_s7 : eq_win_half_s7;

  // regressor of symbol k - 4, one position further down for the second half
  wire [LANE_CX_W-1:0] eq_reg_ontime_s7 = eq_line_old_s7[MCD_EQ_UPD_ONTIME_POS*CX_W+:LANE_CX_W];
  wire [LANE_CX_W-1:0] eq_reg_half_s7 = {
    {CX_W{1'b0}}, eq_line_old_s7[MCD_EQ_UPD_HALF_POS*CX_W+:(MCD_EQ_LANES-1)*CX_W]
  };
  wire [LANE_CX_W-1:0] eq_reg_s7 = eq_ontime_s7 ? eq_reg_ontime_s7 : eq_reg_half_s7;

  // gradient
  wire [MCD_EQ_LANES*STEP2_W-1:0] eq_step2_i_s8;
  wire [MCD_EQ_LANES*STEP2_W-1:0] eq_step2_q_s8;

  mcd_eq_grad #(
      .LANES(MCD_EQ_LANES),
      .VW(VW),
      .ZW(STEP2_W),
      .UPD_W(MCD_EQ_UPD_W)
  ) u_grad (
      .clk(clk),
      .grad_upd_s7({eq_shift_s7, eq_code_s7}),
      .grad_reg_s7(eq_reg_s7),
      .grad_step2_i_s8(eq_step2_i_s8),
      .grad_step2_q_s8(eq_step2_q_s8)
  );

  // stage 8: tap update and context write
  reg [LINE_W-CX_W-1:0] eq_line_old_s8;
  reg [TAPS_W-1:0] eq_taps_old_s8;

  always @(posedge clk) begin
    eq_line_old_s8 <= eq_line_old_s7[0+:LINE_W-CX_W];
    eq_taps_old_s8 <= eq_taps_old_s7;
  end

  wire [TAPS_W-1:0] eq_taps_new_s8;

  assign eq_ctx_wdata_s8 = {eq_pend_s8, eq_taps_new_s8, eq_line_old_s8, eq_v_s8};

  // update lanes: taps 5 to 10 on time, taps 0 to 4 otherwise
  wire [MCD_EQ_LANES*TAP_CX_W-1:0] eq_lane_new_s8;

  genvar ln;
  generate
    for (ln = 0; ln < MCD_EQ_LANES; ln = ln + 1) begin : g_upd
      localparam integer TAP_ON = MCD_EQ_UPD_ONTIME_TAP + ln;
      localparam integer TAP_HALF = (ln < MCD_EQ_UPD_ONTIME_TAP) ? ln : 0;
      wire [TAP_CX_W-1:0] eq_lane_old = eq_ontime_s8 ? eq_taps_old_s8[TAP_ON*TAP_CX_W+:TAP_CX_W] :
          eq_taps_old_s8[TAP_HALF*TAP_CX_W+:TAP_CX_W];
      wire [MCD_EQ_TAP_W-1:0] eq_lane_old_i = eq_lane_old[0+:MCD_EQ_TAP_W];
      wire [MCD_EQ_TAP_W-1:0] eq_lane_old_q = eq_lane_old[MCD_EQ_TAP_W+:MCD_EQ_TAP_W];
      wire [STEP2_W-1:0] eq_lane_step2_i = eq_step2_i_s8[ln*STEP2_W+:STEP2_W];
      wire [STEP2_W-1:0] eq_lane_step2_q = eq_step2_q_s8[ln*STEP2_W+:STEP2_W];

      // W + floor((z + 1) / 2) as floor((2 W + 1 + z) / 2), which rounds the
      // step in the tap adder
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [TSUM_W:0] eq_lane_sum2_i = $signed(
          {{(TSUM_W - MCD_EQ_TAP_W) {eq_lane_old_i[MCD_EQ_TAP_W-1]}}, eq_lane_old_i, 1'b1}
      ) + $signed(
          {eq_lane_step2_i[STEP2_W-1], eq_lane_step2_i}
      );
      wire signed [TSUM_W:0] eq_lane_sum2_q = $signed(
          {{(TSUM_W - MCD_EQ_TAP_W) {eq_lane_old_q[MCD_EQ_TAP_W-1]}}, eq_lane_old_q, 1'b1}
      ) + $signed(
          {eq_lane_step2_q[STEP2_W-1], eq_lane_step2_q}
      );
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [TSUM_W-1:0] eq_lane_sum_i = eq_lane_sum2_i[TSUM_W:1];
      wire signed [TSUM_W-1:0] eq_lane_sum_q = eq_lane_sum2_q[TSUM_W:1];
      wire [MCD_EQ_TAP_W-1:0] eq_lane_sat_i;
      wire [MCD_EQ_TAP_W-1:0] eq_lane_sat_q;

      mcd_eq_sat #(
          .IW(TSUM_W),
          .OW(MCD_EQ_TAP_W)
      ) u_sat_tap_i (
          .sat_in (eq_lane_sum_i),
          .sat_out(eq_lane_sat_i)
      );

      mcd_eq_sat #(
          .IW(TSUM_W),
          .OW(MCD_EQ_TAP_W)
      ) u_sat_tap_q (
          .sat_in (eq_lane_sum_q),
          .sat_out(eq_lane_sat_q)
      );

      assign eq_lane_new_s8[ln*TAP_CX_W+:TAP_CX_W] = {eq_lane_sat_q, eq_lane_sat_i};
    end
  endgenerate

  wire [MCD_EQ_SEED_BINS*SEED_ROW_W-1:0] eq_seed_table = EQ_SEED_TAPS;

  genvar tp;
  generate
    for (tp = 0; tp < MCD_EQ_TAPS; tp = tp + 1) begin : g_tap
      localparam integer LANE_ON = (tp >= MCD_EQ_UPD_ONTIME_TAP) ? tp - MCD_EQ_UPD_ONTIME_TAP : 0;
      localparam integer LANE_HALF = (tp < MCD_EQ_UPD_ONTIME_TAP) ? tp : 0;
      wire eq_tap_upd = eq_upd_s8 &&
          (eq_ontime_s8 ? (tp >= MCD_EQ_UPD_ONTIME_TAP) : (tp < MCD_EQ_UPD_ONTIME_TAP));
      wire [TAP_CX_W-1:0] eq_tap_lane = eq_ontime_s8 ? eq_lane_new_s8[LANE_ON*TAP_CX_W+:TAP_CX_W] :
          eq_lane_new_s8[LANE_HALF*TAP_CX_W+:TAP_CX_W];

      assign eq_taps_new_s8[tp*TAP_CX_W+:TAP_CX_W] =
          eq_tap_upd ? eq_tap_lane : eq_taps_old_s8[tp*TAP_CX_W+:TAP_CX_W];

      localparam [MCD_EQ_TAP_W-1:0] TAP_RESET = (tp == MCD_EQ_REF_TAP) ? MCD_EQ_TAP_ONE : 0;
      wire [MCD_EQ_TAP_W-1:0] eq_tap_seed =
          eq_seed_table[eq_seed_s7[BIN_W-1:0]*SEED_ROW_W+tp*MCD_EQ_TAP_W+:MCD_EQ_TAP_W];

      assign eq_taps_init[tp*TAP_CX_W+:TAP_CX_W] = {
        {MCD_EQ_TAP_W{1'b0}}, eq_seed_s7[BIN_W] ? eq_tap_seed : TAP_RESET
      };
    end
  endgenerate

  // filter operands, taps 0 to 5 on time and 6 to 10 otherwise, before this
  // item's update
  wire [MCD_EQ_LANES*MULT_IN_W-1:0] eq_mult_in_s7;

  generate
    for (ln = 0; ln < MCD_EQ_LANES; ln = ln + 1) begin : g_fir_op
      localparam integer TAP_HALF = MCD_EQ_FIR_HALF_TAP + ((ln < MCD_EQ_LANES - 1) ? ln : 0);
      wire eq_lane_used = eq_ontime_s7 || (ln < MCD_EQ_LANES - 1);
      // the filter uses the upper bits of each tap
      /* verilator lint_off UNUSEDSIGNAL */
      wire [TAP_CX_W-1:0] eq_fir_tap = !eq_lane_used ? {TAP_CX_W{1'b0}} :
          eq_ontime_s7 ? eq_taps_old_s7[ln*TAP_CX_W+:TAP_CX_W] :
          eq_taps_old_s7[TAP_HALF*TAP_CX_W+:TAP_CX_W];
      /* verilator lint_on UNUSEDSIGNAL */
      wire [WU-1:0] eq_fir_w_i = eq_fir_tap[MCD_EQ_TAP_W-1-:WU];
      wire [WU-1:0] eq_fir_w_q = eq_fir_tap[TAP_CX_W-1-:WU];
      wire [VW-1:0] eq_fir_v_i = eq_win_s7[ln*CX_W+:VW];
      wire [VW-1:0] eq_fir_v_q = eq_win_s7[ln*CX_W+VW+:VW];
      wire [WU:0] eq_fir_w_sum = $signed(eq_fir_w_i) + $signed(eq_fir_w_q);
      wire [VW:0] eq_fir_v_diff = $signed(eq_fir_v_q) - $signed(eq_fir_v_i);
      wire [VW:0] eq_fir_v_sum = $signed(eq_fir_v_i) + $signed(eq_fir_v_q);

      assign eq_mult_in_s7[ln*MULT_IN_W+:MULT_IN_W] = {
        eq_fir_v_sum, eq_fir_v_diff, eq_fir_w_sum, eq_fir_v_i, eq_fir_w_q, eq_fir_w_i
      };
    end
  endgenerate

  reg [MCD_EQ_LANES*MULT_IN_W-1:0] eq_mult_in_s8;

  always @(posedge clk) begin
    eq_mult_in_s8 <= eq_mult_in_s7;
  end

  // kept half of the filter sum
  wire eq_vld_s10 = eq_vld_pipe[10];
  wire eq_vld_s11 = eq_vld_pipe[11];
  wire [MCD_HDR_W-1:0] eq_hdr_s10 = eq_hdr_pipe[9*MCD_HDR_W+:MCD_HDR_W];
  wire [MCD_HDR_W-1:0] eq_hdr_s11 = eq_hdr_pipe[10*MCD_HDR_W+:MCD_HDR_W];
  wire [CH_AW-1:0] eq_idx_s10 = eq_hdr_s10[MCD_HDR_CH_LSB+:CH_AW];
  wire [CH_AW-1:0] eq_idx_s11 = eq_hdr_s11[MCD_HDR_CH_LSB+:CH_AW];
  wire eq_ontime_s10 = eq_hdr_s10[MCD_HDR_ONTIME];
  wire eq_ontime_s11 = eq_hdr_s11[MCD_HDR_ONTIME];
  wire eq_flush_s10 = eq_hdr_s10[MCD_HDR_FLUSH];
  wire eq_flush_s11 = eq_hdr_s11[MCD_HDR_FLUSH];
  wire eq_kept_re_s10 = eq_vld_s10 & eq_ontime_s10 & ~eq_flush_s10;
  wire eq_kept_we_s11 = eq_vld_s11 & ~eq_ontime_s11;
  wire [KEPT_W-1:0] eq_kept_rdata_s11;
  wire [KEPT_W-1:0] eq_kept_s11 = eq_flush_s11 ? {KEPT_W{1'b0}} : eq_kept_rdata_s11;
  wire [KEPT_W-1:0] eq_total_s11;

  mcd_ram_1r1w #(
      .DW(KEPT_W),
      .DEPTH(N)
  ) u_kept_ram (
      .clk(clk),
      .we(eq_kept_we_s11),
      .waddr(eq_idx_s11),
      .wdata(eq_total_s11),
      .re(eq_kept_re_s10),
      .raddr(eq_idx_s10),
      .rdata(eq_kept_rdata_s11)
  );

  // filter
  wire [MCD_SW-1:0] eq_y_i_s13;
  wire [MCD_SW-1:0] eq_y_q_s13;

  mcd_eq_fir #(
      .LANES(MCD_EQ_LANES),
      .VW(VW),
      .WU(WU),
      .KW(MCD_EQ_KEPT_W),
      .YW(MCD_SW)
  ) u_fir (
      .clk(clk),
      .fir_in_s8(eq_mult_in_s8),
      .fir_ontime_s11(eq_ontime_s11),
      .fir_kept_s11(eq_kept_s11),
      .fir_total_s11(eq_total_s11),
      .fir_i_s13(eq_y_i_s13),
      .fir_q_s13(eq_y_q_s13)
  );

  // matched-filter sample to the output
  localparam integer X_STAGES = OUT_STAGES - 4;
  localparam integer XCX_W = 2 * XW;
  wire [XCX_W-1:0] eq_x_s4 = {eq_x_q_s4, eq_x_i_s4};
  reg [X_STAGES*XCX_W-1:0] eq_x_pipe;

  always @(posedge clk) begin
    eq_x_pipe <= {eq_x_pipe[(X_STAGES-1)*XCX_W-1:0], eq_x_s4};
  end

  wire [XCX_W-1:0] eq_x_s13 = eq_x_pipe[(X_STAGES-1)*XCX_W+:XCX_W];

  // symbol index to the cma error
  reg [X_STAGES*MCD_EQ_SLOT_W-1:0] eq_slot_pipe;

  always @(posedge clk) begin
    eq_slot_pipe <= {eq_slot_pipe[(X_STAGES-1)*MCD_EQ_SLOT_W-1:0], eq_sym_s4[MCD_EQ_SLOT_W-1:0]};
  end

  wire [MCD_EQ_SLOT_W-1:0] eq_slot_s13 = eq_slot_pipe[(X_STAGES-1)*MCD_EQ_SLOT_W+:MCD_EQ_SLOT_W];

  wire [MCD_HDR_W-1:0] eq_hdr_s13 = eq_hdr_pipe[(OUT_STAGES-1)*MCD_HDR_W+:MCD_HDR_W];
  wire eq_vld_s13 = eq_vld_pipe[OUT_STAGES];

  assign eq_vld = eq_vld_s13;
  assign eq_hdr = eq_hdr_s13;
  assign eq_i = eq_y_i_s13;
  assign eq_q = eq_y_q_s13;
  assign eq_mf_i = {{(MCD_SW - XW) {eq_x_s13[XW-1]}}, eq_x_s13[0+:XW]};
  assign eq_mf_q = {{(MCD_SW - XW) {eq_x_s13[XCX_W-1]}}, eq_x_s13[XW+:XW]};

  // cma error of on-time items
  mcd_eq_cma #(
      .SLOT_AW(SLOT_AW),
      .YW(MCD_EQ_CMA_YW),
      .CODE_W(MCD_EQ_ECODE_W)
  ) u_cma (
      .clk(clk),
      .rst_n(rst_n),
      .cma_vld_s13(eq_vld_s13 & eq_hdr_s13[MCD_HDR_ONTIME]),
      .cma_slot_s13({eq_hdr_s13[MCD_HDR_CH_LSB+:CH_AW], eq_slot_s13}),
      .cma_y_i_s13(eq_y_i_s13[MCD_SW-1-:MCD_EQ_CMA_YW]),
      .cma_y_q_s13(eq_y_q_s13[MCD_SW-1-:MCD_EQ_CMA_YW]),
      .cma_we_s17(eq_cma_we),
      .cma_waddr_s17(eq_cma_waddr),
      .cma_wdata_s17(eq_cma_wdata)
  );

endmodule
