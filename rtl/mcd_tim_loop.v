module mcd_tim_loop #(
    parameter integer NUM_CHANNELS = 8,
    parameter integer AW = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1
) (
    clk,
    rst_n,
    ontime_s2,
    flush_s2,
    ch_s2,
    sps_s2,
    acq_s2,
    trk_s2,
    narrow_s2,
    tag_s2,
    mid_n_s4,
    pv_i_s6,
    pv_q_s6,
    d_i_s6,
    d_q_s6,
    step_we_s8,
    step_ch_s8,
    step_s8,
    step_tag_s8
);

  `include "mcd_defs.vh"
  `include "mcd_tim_defs.vh"

  input wire clk;
  input wire rst_n;

  // on-time strobe, cycle 2
  input wire ontime_s2;
  input wire flush_s2;
  input wire [AW-1:0] ch_s2;
  input wire [MCD_SPS_W-1:0] sps_s2;
  input wire [MCD_TIM_CODE_W-1:0] acq_s2;
  input wire [MCD_TIM_CODE_W-1:0] trk_s2;
  input wire narrow_s2;
  input wire [MCD_TIM_TAG_W-1:0] tag_s2;

  // mid difference n of the last mid strobe, cycle 4
  input wire [2*MCD_TIM_D_W-1:0] mid_n_s4;

  // low-passed sample for the power estimate and gardner difference, cycle 6,
  // the low bits of the sample unused
  // verilator lint_off UNUSEDSIGNAL
  input wire [MCD_TIM_PV_W-1:0] pv_i_s6;
  input wire [MCD_TIM_PV_W-1:0] pv_q_s6;
  // verilator lint_on UNUSEDSIGNAL
  input wire [MCD_TIM_D_W-1:0] d_i_s6;
  input wire [MCD_TIM_D_W-1:0] d_q_s6;

  // step to the position nco, cycle 8
  output wire step_we_s8;
  output wire [AW-1:0] step_ch_s8;
  output wire [MCD_TIM_STEP_W-1:0] step_s8;
  output wire [MCD_TIM_TAG_W-1:0] step_tag_s8;

  localparam integer N = NUM_CHANNELS;
  localparam integer TW = MCD_TIM_TAG_W;
  localparam integer IW = MCD_TIM_INT_W;
  localparam integer WW = MCD_TIM_PW_W;
  localparam integer KW = MCD_TIM_CNT_W;
  localparam integer CW = MCD_TIM_CODE_W;
  localparam integer POW_DW = WW + KW;
  localparam integer DW = MCD_TIM_D_W;
  localparam integer RW = MCD_TIM_RECIP_W + 2;
  localparam integer MP_W = DW + RW;
  localparam integer MR_W = MP_W + MCD_TIM_RECIP_SCALE;
  localparam integer YW = MCD_TIM_PV_W - MCD_TIM_SQ_DROP;
  localparam integer P_W = MCD_TIM_MS_W + MCD_TIM_D_W;
  localparam integer SQ_W = 2 * YW;
  localparam integer EP_W = MCD_TIM_EP_W;
  localparam integer OW = IW - MCD_TIM_INT_CLAMP_SHIFT + 2;
  localparam integer MW = MCD_TIM_MEAN_LOG;
  localparam integer SUMW = OW + MW;
  localparam integer SUM_FROM = MCD_TIM_FINE_SYMBOLS - (1 << MW);

  localparam [WW-1:0] PW_FLOOR = 1 << MCD_TIM_PW_FLOOR_EXP;
  localparam [KW-1:0] CNT_MAX = {KW{1'b1}};
  localparam signed [MR_W-1:0] MS_MAX = (1 <<< (MCD_TIM_MS_W - 1)) - 1;
  localparam signed [MR_W-1:0] MS_MIN = -(1 <<< (MCD_TIM_MS_W - 1));
  localparam signed [P_W:0] EP_MAX = (1 <<< (EP_W - 1)) - 1;
  localparam signed [P_W:0] EP_MIN = -(1 <<< (EP_W - 1));

  integer b;

  wire [POW_DW-1:0] tim_pow_rdata;
  wire [OW-1:0] tim_int_rdata;
  wire [SUMW-1:0] tim_sum_rdata;

  // cycle 3, power normalization and gear
  reg tim_ontime_s3;
  reg tim_flush_s3;
  reg [AW-1:0] tim_ch_s3;
  reg [TW-1:0] tim_tag_s3;
  reg [MCD_SPS_W-1:0] tim_sps_s3;
  reg [CW-1:0] tim_acq_s3;
  reg [CW-1:0] tim_trk_s3;
  reg tim_narrow_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tim_ontime_s3 <= 1'b0;
      tim_flush_s3  <= 1'b0;
    end else begin
      tim_ontime_s3 <= ontime_s2;
      tim_flush_s3  <= flush_s2;
    end
  end

  always @(posedge clk) begin
    tim_ch_s3 <= ch_s2;
    tim_tag_s3 <= tag_s2;
    tim_sps_s3 <= sps_s2;
    tim_acq_s3 <= acq_s2;
    tim_trk_s3 <= trk_s2;
    tim_narrow_s3 <= narrow_s2;
  end

  wire [WW-1:0] tim_pw_s3 = tim_flush_s3 ? {WW{1'b0}} : tim_pow_rdata[WW-1:0];
  wire [KW-1:0] tim_cnt_s3 = tim_flush_s3 ? {KW{1'b0}} : tim_pow_rdata[WW+:KW];
  wire [WW-1:0] tim_pw_floor_s3 = (tim_pw_s3 < PW_FLOOR) ? PW_FLOOR : tim_pw_s3;

  reg [MCD_TIM_EXP_W-1:0] tim_exp_s3;

  always @(*) begin
    tim_exp_s3 = MCD_TIM_PW_FLOOR_EXP[MCD_TIM_EXP_W-1:0];
    for (b = MCD_TIM_PW_FLOOR_EXP; b < WW; b = b + 1) begin
      if (tim_pw_floor_s3[b]) begin
        tim_exp_s3 = b[MCD_TIM_EXP_W-1:0];
      end
    end
  end

  // four bits below the leading one index the table
  // verilator lint_off UNUSEDSIGNAL
  wire [WW-1:0] tim_pw_top_s3 = tim_pw_floor_s3 >> (tim_exp_s3 - 5'd4);
  // verilator lint_on UNUSEDSIGNAL
  wire [3:0] tim_recip_idx_s3 = tim_pw_top_s3[3:0];
  wire [MCD_TIM_RECIP_W-1:0] tim_recip_s3 =
      MCD_TIM_RECIP_TABLE[tim_recip_idx_s3*MCD_TIM_RECIP_W+:MCD_TIM_RECIP_W];
  // third gear of narrow 8PSK, tracking code plus two capped at 15
  wire tim_track_s3 = (tim_cnt_s3 >= MCD_TIM_ACQ_SYMBOLS[KW-1:0]);
  wire tim_fine_s3 = tim_narrow_s3 && (tim_cnt_s3 >= MCD_TIM_FINE_SYMBOLS[KW-1:0]);
  wire [CW:0] tim_trk_up_s3 = {1'b0, tim_trk_s3} + MCD_TIM_FINE_STEP[CW:0];
  wire [CW-1:0] tim_trk_fine_s3 = tim_trk_up_s3[CW] ? {CW{1'b1}} : tim_trk_up_s3[CW-1:0];
  wire [CW-1:0] tim_gear_s3 = tim_fine_s3 ? tim_trk_fine_s3 :
      tim_track_s3 ? tim_trk_s3 : tim_acq_s3;
  wire tim_load_s3 = tim_fine_s3 && (tim_cnt_s3 == MCD_TIM_FINE_SYMBOLS[KW-1:0]);

  reg tim_ontime_s4;
  reg tim_flush_s4;
  reg [AW-1:0] tim_ch_s4;
  reg [TW-1:0] tim_tag_s4;
  reg [MCD_SPS_W-1:0] tim_sps_s4;
  reg [CW-1:0] tim_gear_s4;
  reg tim_load_s4;
  reg tim_low_s4;
  reg tim_freeze_s4;
  reg [MCD_TIM_EXP_W-1:0] tim_exp_s4;
  reg [MCD_TIM_RECIP_W-1:0] tim_recip_s4;
  reg [WW-1:0] tim_pw_s4;
  reg [KW-1:0] tim_cnt_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tim_ontime_s4 <= 1'b0;
      tim_flush_s4  <= 1'b0;
    end else begin
      tim_ontime_s4 <= tim_ontime_s3;
      tim_flush_s4  <= tim_flush_s3;
    end
  end

  always @(posedge clk) begin
    tim_ch_s4 <= tim_ch_s3;
    tim_tag_s4 <= tim_tag_s3;
    tim_sps_s4 <= tim_sps_s3;
    tim_gear_s4 <= tim_gear_s3;
    tim_load_s4 <= tim_load_s3;
    tim_low_s4 <= (tim_sps_s3 < MCD_TIM_LOW_SPS[MCD_SPS_W-1:0]);
    tim_freeze_s4 <= (tim_cnt_s3 < MCD_TIM_SETTLE[KW-1:0]);
    tim_exp_s4 <= tim_exp_s3;
    tim_recip_s4 <= tim_recip_s3;
    tim_pw_s4 <= tim_pw_s3;
    tim_cnt_s4 <= tim_cnt_s3;
  end

  // cycle 4, mid difference times the negated reciprocal
  wire signed [DW-1:0] tim_mid_i_s4 = mid_n_s4[0+:DW];
  wire signed [DW-1:0] tim_mid_q_s4 = mid_n_s4[DW+:DW];
  wire signed [RW-1:0] tim_recip_neg_s4 = -$signed({2'b00, tim_recip_s4});

  reg tim_ontime_s5;
  reg tim_flush_s5;
  reg [AW-1:0] tim_ch_s5;
  reg [TW-1:0] tim_tag_s5;
  reg [MCD_SPS_W-1:0] tim_sps_s5;
  reg [CW-1:0] tim_gear_s5;
  reg tim_load_s5;
  reg tim_freeze_s5;
  reg [5:0] tim_shamt_s5;
  reg signed [MP_W-1:0] tim_mp_i_s5;
  reg signed [MP_W-1:0] tim_mp_q_s5;
  reg [WW-1:0] tim_pw_s5;
  reg [KW-1:0] tim_cnt_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tim_ontime_s5 <= 1'b0;
      tim_flush_s5  <= 1'b0;
    end else begin
      tim_ontime_s5 <= tim_ontime_s4;
      tim_flush_s5  <= tim_flush_s4;
    end
  end

  wire [MP_W-1:0] tim_mp_i_s4;
  wire [MP_W-1:0] tim_mp_q_s4;

  mcd_mul_booth #(
      .A_W  (DW),
      .B_W  (RW),
      .OUT_W(MP_W)
  ) u_mp_i (
      .a   (tim_mid_i_s4),
      .b   (tim_recip_neg_s4),
      .prod(tim_mp_i_s4)
  );

  mcd_mul_booth #(
      .A_W  (DW),
      .B_W  (RW),
      .OUT_W(MP_W)
  ) u_mp_q (
      .a   (tim_mid_q_s4),
      .b   (tim_recip_neg_s4),
      .prod(tim_mp_q_s4)
  );

  always @(posedge clk) begin
    tim_ch_s5 <= tim_ch_s4;
    tim_tag_s5 <= tim_tag_s4;
    tim_sps_s5 <= tim_sps_s4;
    tim_gear_s5 <= tim_gear_s4;
    tim_load_s5 <= tim_load_s4;
    tim_freeze_s5 <= tim_freeze_s4;
    // one more bit below 2.5 samples per symbol halves both gains, because
    // the gain per symbol is highest there and lets the pattern noise of a
    // low roll-off through to the strobes
    tim_shamt_s5 <= {1'b0, tim_exp_s4} - MCD_TIM_MS_SHIFT_BASE[5:0] + {2'b00, tim_gear_s4} +
        {5'd0, tim_low_s4};
    tim_mp_i_s5 <= tim_mp_i_s4;
    tim_mp_q_s5 <= tim_mp_q_s4;
    tim_pw_s5 <= tim_pw_s4;
    tim_cnt_s5 <= tim_cnt_s4;
  end

  // cycle 5, scaled mid sample
  // the table holds the reciprocal over 2^7
  wire signed [MR_W-1:0] tim_mr_i_s5 = {tim_mp_i_s5, {MCD_TIM_RECIP_SCALE{1'b0}}};
  wire signed [MR_W-1:0] tim_mr_q_s5 = {tim_mp_q_s5, {MCD_TIM_RECIP_SCALE{1'b0}}};
  wire signed [MR_W-1:0] tim_mr_i_sh_s5 = tim_mr_i_s5 >>> tim_shamt_s5;
  wire signed [MR_W-1:0] tim_mr_q_sh_s5 = tim_mr_q_s5 >>> tim_shamt_s5;
  wire [MCD_TIM_MS_W-1:0] tim_ms_i_n = (tim_mr_i_sh_s5 > MS_MAX) ? MS_MAX[MCD_TIM_MS_W-1:0] :
      (tim_mr_i_sh_s5 < MS_MIN) ? MS_MIN[MCD_TIM_MS_W-1:0] : tim_mr_i_sh_s5[MCD_TIM_MS_W-1:0];
  wire [MCD_TIM_MS_W-1:0] tim_ms_q_n = (tim_mr_q_sh_s5 > MS_MAX) ? MS_MAX[MCD_TIM_MS_W-1:0] :
      (tim_mr_q_sh_s5 < MS_MIN) ? MS_MIN[MCD_TIM_MS_W-1:0] : tim_mr_q_sh_s5[MCD_TIM_MS_W-1:0];

  reg tim_ontime_s6;
  reg tim_flush_s6;
  reg [AW-1:0] tim_ch_s6;
  reg [TW-1:0] tim_tag_s6;
  reg [MCD_SPS_W-1:0] tim_sps_s6;
  reg [CW-1:0] tim_gear_s6;
  reg tim_load_s6;
  reg tim_freeze_s6;
  reg signed [MCD_TIM_MS_W-1:0] tim_ms_i_s6;
  reg signed [MCD_TIM_MS_W-1:0] tim_ms_q_s6;
  reg [WW-1:0] tim_pw_s6;
  reg [KW-1:0] tim_cnt_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tim_ontime_s6 <= 1'b0;
      tim_flush_s6  <= 1'b0;
    end else begin
      tim_ontime_s6 <= tim_ontime_s5;
      tim_flush_s6  <= tim_flush_s5;
    end
  end

  always @(posedge clk) begin
    tim_ch_s6 <= tim_ch_s5;
    tim_tag_s6 <= tim_tag_s5;
    tim_sps_s6 <= tim_sps_s5;
    tim_gear_s6 <= tim_gear_s5;
    tim_load_s6 <= tim_load_s5;
    tim_freeze_s6 <= tim_freeze_s5;
    tim_ms_i_s6 <= tim_ms_i_n;
    tim_ms_q_s6 <= tim_ms_q_n;
    tim_pw_s6 <= tim_pw_s5;
    tim_cnt_s6 <= tim_cnt_s5;
  end

  // cycle 6, gardner products and output power from the top bits of y
  wire signed [YW-1:0] tim_y_i_top_s6 = pv_i_s6[MCD_TIM_PV_W-1:MCD_TIM_SQ_DROP];
  wire signed [YW-1:0] tim_y_q_top_s6 = pv_q_s6[MCD_TIM_PV_W-1:MCD_TIM_SQ_DROP];

  reg tim_ontime_s7;
  reg tim_flush_s7;
  reg [AW-1:0] tim_ch_s7;
  reg [TW-1:0] tim_tag_s7;
  reg [MCD_SPS_W-1:0] tim_sps_s7;
  reg [CW-1:0] tim_gear_s7;
  reg tim_load_s7;
  reg tim_freeze_s7;
  reg signed [P_W-1:0] tim_prod_i_s7;
  reg signed [P_W-1:0] tim_prod_q_s7;
  reg [SQ_W-1:0] tim_sq_i_s7;
  reg [SQ_W-1:0] tim_sq_q_s7;
  reg [WW-1:0] tim_pw_s7;
  reg [KW-1:0] tim_cnt_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tim_ontime_s7 <= 1'b0;
      tim_flush_s7  <= 1'b0;
    end else begin
      tim_ontime_s7 <= tim_ontime_s6;
      tim_flush_s7  <= tim_flush_s6;
    end
  end

  wire [ P_W-1:0] tim_prod_i_s6;
  wire [ P_W-1:0] tim_prod_q_s6;
  wire [SQ_W-1:0] tim_sq_i_s6;
  wire [SQ_W-1:0] tim_sq_q_s6;

  mcd_mul_booth #(
      .A_W  (MCD_TIM_MS_W),
      .B_W  (DW),
      .OUT_W(P_W)
  ) u_prod_i (
      .a   (tim_ms_i_s6),
      .b   (d_i_s6),
      .prod(tim_prod_i_s6)
  );

  mcd_mul_booth #(
      .A_W  (MCD_TIM_MS_W),
      .B_W  (DW),
      .OUT_W(P_W)
  ) u_prod_q (
      .a   (tim_ms_q_s6),
      .b   (d_q_s6),
      .prod(tim_prod_q_s6)
  );

  mcd_mul_booth #(
      .A_W  (YW),
      .B_W  (YW),
      .OUT_W(SQ_W)
  ) u_sq_i (
      .a   (tim_y_i_top_s6),
      .b   (tim_y_i_top_s6),
      .prod(tim_sq_i_s6)
  );

  mcd_mul_booth #(
      .A_W  (YW),
      .B_W  (YW),
      .OUT_W(SQ_W)
  ) u_sq_q (
      .a   (tim_y_q_top_s6),
      .b   (tim_y_q_top_s6),
      .prod(tim_sq_q_s6)
  );

  always @(posedge clk) begin
    tim_ch_s7 <= tim_ch_s6;
    tim_tag_s7 <= tim_tag_s6;
    tim_sps_s7 <= tim_sps_s6;
    tim_gear_s7 <= tim_gear_s6;
    tim_load_s7 <= tim_load_s6;
    tim_freeze_s7 <= tim_freeze_s6;
    tim_prod_i_s7 <= tim_prod_i_s6;
    tim_prod_q_s7 <= tim_prod_q_s6;
    tim_sq_i_s7 <= tim_sq_i_s6;
    tim_sq_q_s7 <= tim_sq_q_s6;
    tim_pw_s7 <= tim_pw_s6;
    tim_cnt_s7 <= tim_cnt_s6;
  end

  // cycle 7, normalized error terms
  wire signed [P_W:0] tim_err_s7 = tim_prod_i_s7 + tim_prod_q_s7;
  wire signed [EP_W-1:0] tim_ep_n = tim_freeze_s7 ? {EP_W{1'b0}} :
      (tim_err_s7 > EP_MAX) ? EP_MAX[EP_W-1:0] :
      (tim_err_s7 < EP_MIN) ? EP_MIN[EP_W-1:0] : tim_err_s7[EP_W-1:0];
  wire signed [EP_W-1:0] tim_ei_n = tim_ep_n >>> tim_gear_s7;
  // one and a half times the power of the top 14 bits stays below 3 * 2^26
  // verilator lint_off UNUSEDSIGNAL
  wire [SQ_W:0] tim_sq_sum_s7 = tim_sq_i_s7 + tim_sq_q_s7 + {1'b0, tim_sq_i_s7[SQ_W-1:1]} +
      {1'b0, tim_sq_q_s7[SQ_W-1:1]};
  // verilator lint_on UNUSEDSIGNAL

  // step bounds
  // sps stays below 2^19, so the top bit is zero
  // verilator lint_off UNUSEDSIGNAL
  wire [IW:0] tim_nom30_full_s7 = {tim_sps_s7, {MCD_TIM_NOM30_SHIFT{1'b0}}};
  // verilator lint_on UNUSEDSIGNAL
  wire [IW-1:0] tim_nom30_s7 = tim_nom30_full_s7[IW-1:0];
  // integrator bound, 3N/4096, below 2^22
  // verilator lint_off UNUSEDSIGNAL
  wire [IW-1:0] tim_reach_n = (tim_nom30_s7 >> MCD_TIM_INT_CLAMP_SHIFT) +
      (tim_nom30_s7 >> (MCD_TIM_INT_CLAMP_SHIFT + 1));
  // verilator lint_on UNUSEDSIGNAL

  reg tim_ontime_s8;
  reg tim_flush_s8;
  reg [AW-1:0] tim_ch_s8;
  reg [TW-1:0] tim_tag_s8;
  reg [IW-1:0] tim_nom30_s8;
  reg [IW-1:0] tim_lo30_s8;
  reg [IW-1:0] tim_hi30_s8;
  reg signed [OW-1:0] tim_reach_s8;
  reg signed [EP_W-1:0] tim_ep_s8;
  reg signed [EP_W-1:0] tim_ei_s8;
  reg [WW-1:0] tim_q_s8;
  reg [WW-1:0] tim_pw_s8;
  reg [KW-1:0] tim_cnt_s8;
  reg tim_load_s8;
  reg tim_sum_on_s8;
  reg tim_sum_first_s8;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tim_ontime_s8 <= 1'b0;
      tim_flush_s8  <= 1'b0;
    end else begin
      tim_ontime_s8 <= tim_ontime_s7;
      tim_flush_s8  <= tim_flush_s7;
    end
  end

  always @(posedge clk) begin
    tim_ch_s8 <= tim_ch_s7;
    tim_tag_s8 <= tim_tag_s7;
    tim_nom30_s8 <= tim_nom30_s7;
    tim_lo30_s8 <= tim_nom30_s7 - (tim_nom30_s7 >> MCD_TIM_CLAMP_SHIFT);
    tim_hi30_s8 <= tim_nom30_s7 + (tim_nom30_s7 >> MCD_TIM_CLAMP_SHIFT);
    tim_reach_s8 <= {1'b0, tim_reach_n[OW-2:0]};
    tim_ep_s8 <= tim_ep_n;
    tim_ei_s8 <= tim_ei_n;
    tim_q_s8 <= tim_sq_sum_s7[WW-1:0];
    tim_pw_s8 <= tim_pw_s7;
    tim_cnt_s8 <= tim_cnt_s7;
    tim_load_s8 <= tim_load_s7;
    tim_sum_on_s8 <= (tim_cnt_s7 >= SUM_FROM[KW-1:0]) &&
        (tim_cnt_s7 < MCD_TIM_FINE_SYMBOLS[KW-1:0]);
    tim_sum_first_s8 <= (tim_cnt_s7 == SUM_FROM[KW-1:0]);
  end

  // cycle 8, pi filter, clamp and loop writes
  // the integrator context holds i - n30, which its bound keeps below 2^22
  wire signed [OW-1:0] tim_mean_s8 = tim_sum_rdata[MW+:OW];
  wire signed [OW-1:0] tim_off_s8 = tim_flush_s8 ? {OW{1'b0}} :
      tim_load_s8 ? tim_mean_s8 : tim_int_rdata;

  // sum of the integrator as read by the strobes before the shift
  wire signed [SUMW-1:0] tim_sum_base_s8 = tim_sum_first_s8 ? {SUMW{1'b0}} : tim_sum_rdata;
  wire signed [SUMW-1:0] tim_sum_new_s8 = tim_sum_base_s8 +
      {{MW{tim_int_rdata[OW-1]}}, tim_int_rdata};

  wire signed [IW+1:0] tim_nom_sx_s8 = {2'b00, tim_nom30_s8};
  wire signed [IW+1:0] tim_lo_sx_s8 = {2'b00, tim_lo30_s8};
  wire signed [IW+1:0] tim_hi_sx_s8 = {2'b00, tim_hi30_s8};
  wire signed [IW+1:0] tim_off_sx_s8 = {{(IW + 2 - OW) {tim_off_s8[OW-1]}}, tim_off_s8};
  wire signed [IW+1:0] tim_ep_sx_s8 = {{(IW + 2 - EP_W) {tim_ep_s8[EP_W-1]}}, tim_ep_s8};
  wire signed [IW+1:0] tim_ei_sx_s8 = {{(IW + 2 - EP_W) {tim_ei_s8[EP_W-1]}}, tim_ei_s8};
  wire signed [EP_W:0] tim_off_ex_s8 = {{(EP_W + 1 - OW) {tim_off_s8[OW-1]}}, tim_off_s8};
  wire signed [EP_W:0] tim_ei_ex_s8 = {tim_ei_s8[EP_W-1], tim_ei_s8};
  wire signed [EP_W:0] tim_reach_ex_s8 = {{(EP_W + 1 - OW) {1'b0}}, tim_reach_s8};

  // the four-input sum takes two carry-save levels ahead of its adder, which
  // keeps the error sum of cycle 7 free of a second add
  wire signed [IW+1:0] tim_u_raw_s8 = tim_nom_sx_s8 + tim_off_sx_s8 + tim_ep_sx_s8 + tim_ei_sx_s8;
  wire signed [EP_W:0] tim_off_raw_s8 = tim_off_ex_s8 + tim_ei_ex_s8;
  // clamped to the step range, so the top bits are zero
  // verilator lint_off UNUSEDSIGNAL
  wire signed [IW+1:0] tim_u_s8 = (tim_u_raw_s8 < tim_lo_sx_s8) ? tim_lo_sx_s8 :
      (tim_u_raw_s8 > tim_hi_sx_s8) ? tim_hi_sx_s8 : tim_u_raw_s8;
  // verilator lint_on UNUSEDSIGNAL

  // the integrator alone is held within 3/4096 of nominal, because pattern
  // noise from a strong neighbour otherwise walks it far off as symbols slip
  wire signed [OW-1:0] tim_off_new_s8 = (tim_off_raw_s8 < -tim_reach_ex_s8) ? -tim_reach_s8 :
      (tim_off_raw_s8 > tim_reach_ex_s8) ? tim_reach_s8 : tim_off_raw_s8[OW-1:0];

  wire signed [WW:0] tim_pw_diff_s8 = $signed({1'b0, tim_q_s8}) - $signed({1'b0, tim_pw_s8});
  wire signed [WW:0] tim_pw_step_s8 = (tim_cnt_s8 < MCD_TIM_SETTLE[KW-1:0]) ?
      (tim_pw_diff_s8 >>> MCD_TIM_PW_SHIFT_FAST) : (tim_pw_diff_s8 >>> MCD_TIM_PW_SHIFT_SLOW);
  // the average never leaves the range of its input
  // verilator lint_off UNUSEDSIGNAL
  wire [WW:0] tim_pw_new_s8 = {1'b0, tim_pw_s8} + tim_pw_step_s8;
  // verilator lint_on UNUSEDSIGNAL
  wire [KW-1:0] tim_cnt_new_s8 = (tim_cnt_s8 == CNT_MAX) ? CNT_MAX : tim_cnt_s8 + 1'b1;

  // six fraction bits of the step are dropped for the nco
  assign step_we_s8 = tim_ontime_s8;
  assign step_ch_s8 = tim_ch_s8;
  assign step_s8 = tim_u_s8[IW-1:MCD_TIM_LOOP_SHIFT];
  assign step_tag_s8 = tim_tag_s8;

  // loop contexts, touched by on-time strobes only
  mcd_ram_1r1w #(
      .DW(POW_DW),
      .DEPTH(N)
  ) u_pow_ram (
      .clk(clk),
      .we(tim_ontime_s8),
      .waddr(tim_ch_s8),
      .wdata({tim_cnt_new_s8, tim_pw_new_s8[WW-1:0]}),
      .re(ontime_s2),
      .raddr(ch_s2),
      .rdata(tim_pow_rdata)
  );

  mcd_ram_1r1w #(
      .DW(OW),
      .DEPTH(N)
  ) u_int_ram (
      .clk(clk),
      .we(tim_ontime_s8),
      .waddr(tim_ch_s8),
      .wdata(tim_off_new_s8),
      .re(tim_ontime_s7),
      .raddr(tim_ch_s7),
      .rdata(tim_int_rdata)
  );

  mcd_ram_1r1w #(
      .DW(SUMW),
      .DEPTH(N)
  ) u_sum_ram (
      .clk(clk),
      .we(tim_ontime_s8 && tim_sum_on_s8),
      .waddr(tim_ch_s8),
      .wdata(tim_sum_new_s8),
      .re(tim_ontime_s7),
      .raddr(tim_ch_s7),
      .rdata(tim_sum_rdata)
  );

endmodule
