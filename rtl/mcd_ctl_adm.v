module mcd_ctl_adm #(
    parameter integer NUM_CHANNELS = 8,
    parameter integer NUM_LANES = 1
) (
    clk,
    rst_n,
    reg_commit_mask,
    tok_busy,
    adm_start,
    adm_inflight,
    reg_bank_busy,
    adm_rd_vld,
    adm_rd_ch,
    reg_req_set,
    adm_refuse_evt,
    adm_reason,
    adm_cls_vld,
    adm_cls_ch,
    adm_cls_off,
    adm_cls_lane,
    adm_cls_hitless,
    adm_cls_hold,
    ctl_freq,
    ctl_cic_r,
    ctl_hb,
    ctl_sps,
    ctl_mod,
    ctl_sync_en,
    ctl_sync_t,
    ctl_sync,
    ctl_loop,
    ctl_eq,
    ctl_agc,
    ctl_mf_fstep,
    ctl_mf_gdelay,
    ctl_mf_load_vld,
    ctl_mf_load_ch,
    ctl_mf_load_rolloff,
    ctl_mf_load_lane,
    adm_lane_load
);

  `include "mcd_defs.vh"
  `include "mcd_regs.vh"
  `include "mcd_ctl_defs.vh"

  input wire clk;
  input wire rst_n;

  // requests
  input wire [NUM_CHANNELS-1:0] reg_commit_mask;
  input wire [NUM_CHANNELS-1:0] tok_busy;
  output wire [NUM_CHANNELS-1:0] adm_start;
  output wire [NUM_CHANNELS-1:0] adm_inflight;

  // request set from its shadow bank, a cycle after the read
  input wire reg_bank_busy;
  output wire adm_rd_vld;
  output wire [MCD_CH_W-1:0] adm_rd_ch;
  input wire [MCD_CTL_SET_W-1:0] reg_req_set;

  // outcome
  output wire [NUM_CHANNELS-1:0] adm_refuse_evt;
  output wire [NUM_CHANNELS*MCD_REFUSE_W-1:0] adm_reason;

  // classified commit, one per cycle at most
  output wire adm_cls_vld;
  output wire [MCD_CH_W-1:0] adm_cls_ch;
  output wire adm_cls_off;
  output wire adm_cls_lane;
  output wire adm_cls_hitless;
  output wire [MCD_HOLD_W-1:0] adm_cls_hold;

  // committed sets
  output wire [NUM_CHANNELS*MCD_FREQ_W-1:0] ctl_freq;
  output wire [NUM_CHANNELS*MCD_CIC_R_W-1:0] ctl_cic_r;
  output wire [NUM_CHANNELS*MCD_HB_W-1:0] ctl_hb;
  output wire [NUM_CHANNELS*MCD_SPS_W-1:0] ctl_sps;
  output wire [NUM_CHANNELS*MCD_MOD_W-1:0] ctl_mod;
  output wire [NUM_CHANNELS-1:0] ctl_sync_en;
  output wire [NUM_CHANNELS*MCD_MODE_SYNC_T_W-1:0] ctl_sync_t;
  output wire [NUM_CHANNELS*MCD_REG_W-1:0] ctl_sync;
  output wire [NUM_CHANNELS*MCD_REG_W-1:0] ctl_loop;
  output wire [NUM_CHANNELS*MCD_REG_W-1:0] ctl_eq;
  output wire [NUM_CHANNELS*MCD_REG_W-1:0] ctl_agc;
  output wire [NUM_CHANNELS*MCD_CFREQ_W-1:0] ctl_mf_fstep;
  output wire [NUM_CHANNELS*MCD_GDELAY_W-1:0] ctl_mf_gdelay;

  // matched filter bank loads
  output wire ctl_mf_load_vld;
  output wire [MCD_CH_W-1:0] ctl_mf_load_ch;
  output wire [MCD_ROLLOFF_W-1:0] ctl_mf_load_rolloff;
  output wire [MCD_LANE_W-1:0] ctl_mf_load_lane;

  // lane loads
  output wire [NUM_LANES*MCD_LOAD_W-1:0] adm_lane_load;

  localparam integer N = NUM_CHANNELS;
  localparam integer L = NUM_LANES;
  localparam integer SW = MCD_CTL_SET_W;
  localparam integer CW = MCD_CTL_CONTRIB_W;
  localparam integer TW = MCD_CTL_THR_W;
  localparam integer PW = MCD_CTL_P_W;
  localparam integer LANE_IDX_W = (L > 1) ? $clog2(L) : 1;
  localparam [MCD_CIC_R_W-1:0] R_MIN = MCD_CIC_R_MIN[MCD_CIC_R_W-1:0];
  localparam [MCD_CIC_R_W-1:0] R_MAX = MCD_CIC_R_MAX[MCD_CIC_R_W-1:0];
  localparam [MCD_HB_W-1:0] HB_MAX = MCD_HB_MAX[MCD_HB_W-1:0];
  localparam [MCD_ROLLOFF_W-1:0] ROLLOFF_MIN = MCD_ROLLOFF_MIN[MCD_ROLLOFF_W-1:0];
  localparam [MCD_ROLLOFF_W-1:0] ROLLOFF_MAX = MCD_ROLLOFF_MAX[MCD_ROLLOFF_W-1:0];
  localparam [TW-1:0] LOAD_LIMIT = MCD_LOAD_LIMIT[TW-1:0];
  localparam [MCD_CTL_R_W_W-1:0] MIN_SPACING = MCD_MIN_SPACING[MCD_CTL_R_W_W-1:0];
  localparam [MCD_CTL_W_W-1:0] HOLD_MAX = MCD_CTL_HOLD_MAX[MCD_CTL_W_W-1:0];
  localparam integer TSW = MCD_MODE_SYNC_T_W;
  localparam integer WORD_W = MCD_REG_W;
  localparam integer P_SHIFT_W = MCD_CTL_P0_W + MCD_HB_MAX;
  localparam integer R_RANGE = 1 << MCD_CIC_R_W;
  localparam [TSW-1:0] SYNC_T_MIN = MCD_SYNC_T_MIN[TSW-1:0];
  localparam [TSW-1:0] SYNC_T_MAX = MCD_SYNC_T_MAX[TSW-1:0];
  localparam [WORD_W-1:0] MODE_OFF = {{(WORD_W - 1) {1'b0}}, 1'b1} << MCD_MODE_OFF;

  // a channel starts disabled whatever the shadow reset value of MODE
  localparam [SW-1:0] CMT_RESET = {
    MCD_RST_AGC,
    MCD_RST_EQ,
    MCD_RST_SYNC,
    MCD_RST_LOOP,
    MCD_RST_MODE | MODE_OFF,
    MCD_RST_DECIM,
    MCD_RST_FREQ
  };

  function [MCD_CH_W-1:0] lowest_index;
    input [N-1:0] mask;
    integer i;
    begin
      lowest_index = {MCD_CH_W{1'b0}};
      for (i = N - 1; i >= 0; i = i - 1) begin
        if (mask[i]) begin
          lowest_index = i[MCD_CH_W-1:0];
        end
      end
    end
  endfunction

  // twice the chflt and interpolator delay, cic output samples
  function [MCD_CTL_GD_TAB_W-1:0] gd2;
    input [MCD_HB_W-1:0] hb;
    begin
      case (hb)
        3'd0: gd2 = MCD_CTL_GD2_0[MCD_CTL_GD_TAB_W-1:0];
        3'd1: gd2 = MCD_CTL_GD2_1[MCD_CTL_GD_TAB_W-1:0];
        3'd2: gd2 = MCD_CTL_GD2_2[MCD_CTL_GD_TAB_W-1:0];
        3'd3: gd2 = MCD_CTL_GD2_3[MCD_CTL_GD_TAB_W-1:0];
        default: gd2 = MCD_CTL_GD2_4[MCD_CTL_GD_TAB_W-1:0];
      endcase
    end
  endfunction

  // ones in a word, as a balanced adder tree
  // each level adds pairs of the level below and is one bit wider
  localparam integer PAIR_W = 2;
  localparam integer QUAD_W = PAIR_W + 1;
  localparam integer OCT_W = QUAD_W + 1;
  localparam integer HALF_W = OCT_W + 1;

  function [TSW-1:0] ones;
    input [WORD_W-1:0] bits;
    reg [WORD_W/2*PAIR_W-1:0] pair;
    reg [WORD_W/4*QUAD_W-1:0] quad;
    reg [WORD_W/8*OCT_W-1:0] oct;
    reg [WORD_W/16*HALF_W-1:0] half;
    integer i;
    begin
      for (i = 0; i < WORD_W / 2; i = i + 1) begin
        pair[PAIR_W*i+:PAIR_W] = {1'b0, bits[2*i]} + {1'b0, bits[2*i+1]};
      end
      for (i = 0; i < WORD_W / 4; i = i + 1) begin
        quad[QUAD_W*i+:QUAD_W] = {1'b0, pair[2*PAIR_W*i+:PAIR_W]} +
            {1'b0, pair[(2*i+1)*PAIR_W+:PAIR_W]};
      end
      for (i = 0; i < WORD_W / 8; i = i + 1) begin
        oct[OCT_W*i+:OCT_W] = {1'b0, quad[2*QUAD_W*i+:QUAD_W]} +
            {1'b0, quad[(2*i+1)*QUAD_W+:QUAD_W]};
      end
      for (i = 0; i < WORD_W / 16; i = i + 1) begin
        half[HALF_W*i+:HALF_W] = {1'b0, oct[2*OCT_W*i+:OCT_W]} + {1'b0, oct[(2*i+1)*OCT_W+:OCT_W]};
      end
      ones = {1'b0, half[0+:HALF_W]} + {1'b0, half[HALF_W+:HALF_W]};
    end
  endfunction

  // load contribution ceil(4096 / R)
  wire [CW-1:0] adm_contrib_tab[0:R_RANGE-1];
  genvar r;
  generate
    for (r = 0; r < R_RANGE; r = r + 1) begin : g_contrib
      localparam integer VALUE = (r < MCD_CIC_R_MIN || r > MCD_CIC_R_MAX) ? 0 :
          (MCD_CTL_LOAD_UNIT + r - 1) / r;
      assign adm_contrib_tab[r] = VALUE[CW-1:0];
    end
  endgenerate

  // request capture
  wire [N-1:0] adm_req_busy = tok_busy | adm_inflight;
  assign adm_start = reg_commit_mask & ~adm_req_busy;

  wire [N*SW-1:0] adm_cmt_flat;
  reg [N-1:0] adm_busy_refused_q;

  // requests in write order, one stamp per write, the bits of one write in
  // ascending channel order, one request started every other cycle
  localparam integer STW = MCD_CTL_STAMP_W;
  reg [N-1:0] adm_pend_q;
  reg [STW-1:0] adm_head_q;
  reg [STW-1:0] adm_tail_q;
  wire [N-1:0] adm_head_mask;
  reg adm_vld_s1;

  genvar q;
  generate
    for (q = 0; q < N; q = q + 1) begin : g_stamp
      reg [STW-1:0] adm_stamp_q;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          adm_stamp_q <= {STW{1'b0}};
        end else if (adm_start[q]) begin
          adm_stamp_q <= adm_tail_q;
        end
      end
      assign adm_head_mask[q] = adm_pend_q[q] && (adm_stamp_q == adm_head_q);
    end
  endgenerate

  wire adm_vld_s0 = !adm_vld_s1 && (adm_head_mask != {N{1'b0}});
  wire [MCD_CH_W-1:0] adm_ch_s0 = lowest_index(adm_head_mask);
  wire [N-1:0] adm_onehot_s0 = {{(N - 1) {1'b0}}, adm_vld_s0} << adm_ch_s0;
  wire adm_head_done = adm_vld_s0 && ((adm_head_mask & ~adm_onehot_s0) == {N{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_pend_q <= {N{1'b0}};
      adm_head_q <= {STW{1'b0}};
      adm_tail_q <= {STW{1'b0}};
      adm_busy_refused_q <= {N{1'b0}};
    end else begin
      adm_busy_refused_q <= reg_commit_mask & adm_req_busy;
      adm_pend_q <= (adm_pend_q & ~adm_onehot_s0) | adm_start;
      if (adm_start != {N{1'b0}}) begin
        adm_tail_q <= adm_tail_q + 1'b1;
      end
      if (adm_head_done) begin
        adm_head_q <= adm_head_q + 1'b1;
      end
    end
  end

  // s1: channel selected
  // the request bank is read in s0, or in s1 when the setup phase of a register
  // access holds the read port in s0
  reg [MCD_CH_W-1:0] adm_ch_s1;
  reg adm_late_s1;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_vld_s1  <= 1'b0;
      adm_ch_s1   <= {MCD_CH_W{1'b0}};
      adm_late_s1 <= 1'b0;
    end else begin
      adm_vld_s1  <= adm_vld_s0;
      adm_ch_s1   <= adm_ch_s0;
      adm_late_s1 <= adm_vld_s0 & reg_bank_busy;
    end
  end

  assign adm_rd_vld = (adm_vld_s0 & ~reg_bank_busy) | (adm_vld_s1 & adm_late_s1);
  assign adm_rd_ch  = adm_vld_s1 ? adm_ch_s1 : adm_ch_s0;

  // the mask keeps the reserved bits constant in this module
  wire [SW-1:0] adm_bank_set = reg_req_set & MCD_CTL_SET_MASK;
  reg  [SW-1:0] adm_early_set_s2;
  always @(posedge clk) begin
    if (adm_vld_s1 && !adm_late_s1) begin
      adm_early_set_s2 <= adm_bank_set;
    end
  end

  // s2: fields of the request and the committed set
  reg adm_vld_s2;
  reg [MCD_CH_W-1:0] adm_ch_s2;
  reg adm_late_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_vld_s2  <= 1'b0;
      adm_ch_s2   <= {MCD_CH_W{1'b0}};
      adm_late_s2 <= 1'b0;
    end else begin
      adm_vld_s2  <= adm_vld_s1;
      adm_ch_s2   <= adm_ch_s1;
      adm_late_s2 <= adm_late_s1;
    end
  end

  wire [SW-1:0] adm_set_s2 = adm_late_s2 ? adm_bank_set : adm_early_set_s2;
  wire [SW-1:0] adm_cmt_s2 = adm_cmt_flat[adm_ch_s2*SW+:SW];
  wire [MCD_FREQ_W-1:0] adm_freq_s2 = adm_set_s2[MCD_CTL_S_FREQ*WORD_W+:WORD_W];
  wire [MCD_CIC_R_W-1:0] adm_r_s2 =
      adm_set_s2[MCD_CTL_S_DECIM*WORD_W+MCD_DECIM_CIC_R_LSB+:MCD_CIC_R_W];
  wire [MCD_HB_W-1:0] adm_hb_s2 = adm_set_s2[MCD_CTL_S_DECIM*WORD_W+MCD_DECIM_HB_LSB+:MCD_HB_W];
  wire [MCD_SPS_W-1:0] adm_sps_s2 = adm_set_s2[MCD_CTL_S_DECIM*WORD_W+MCD_DECIM_SPS_LSB+:MCD_SPS_W];
  wire [MCD_MOD_W-1:0] adm_mod_s2 = adm_set_s2[MCD_CTL_S_MODE*WORD_W+MCD_MODE_MOD_LSB+:MCD_MOD_W];
  wire [MCD_ROLLOFF_W-1:0] adm_rolloff_s2 =
      adm_set_s2[MCD_CTL_S_MODE*WORD_W+MCD_MODE_ROLLOFF_LSB+:MCD_ROLLOFF_W];
  wire adm_lane_s2 = adm_set_s2[MCD_CTL_S_MODE*WORD_W+MCD_MODE_LANE];
  wire adm_off_s2 = adm_set_s2[MCD_CTL_S_MODE*WORD_W+MCD_MODE_OFF];
  wire adm_sync_en_s2 = adm_set_s2[MCD_CTL_S_MODE*WORD_W+MCD_MODE_SYNC_EN];
  wire [TSW-1:0] adm_sync_t_s2 = adm_set_s2[MCD_CTL_S_MODE*WORD_W+MCD_MODE_SYNC_T_LSB+:TSW];
  wire [MCD_FREQ_W-1:0] adm_cmt_freq_s2 = adm_cmt_s2[MCD_CTL_S_FREQ*WORD_W+:WORD_W];
  wire [MCD_CIC_R_W-1:0] adm_cmt_r_s2 =
      adm_cmt_s2[MCD_CTL_S_DECIM*WORD_W+MCD_DECIM_CIC_R_LSB+:MCD_CIC_R_W];
  wire adm_cmt_lane_s2 = adm_cmt_s2[MCD_CTL_S_MODE*WORD_W+MCD_MODE_LANE];
  wire adm_cmt_en_s2 = ~adm_cmt_s2[MCD_CTL_S_MODE*WORD_W+MCD_MODE_OFF];
  wire adm_diff_s2 = (adm_set_s2[SW-1:WORD_W] != adm_cmt_s2[SW-1:WORD_W]);

  // request set for the committed copy, held from s3 to the decision in s4
  reg [SW-1:0] adm_req_set_q;
  always @(posedge clk) begin
    if (adm_vld_s2) begin
      adm_req_set_q <= adm_set_s2;
    end
  end

  // s3: field ranges, r x sps, contribution of the new r
  // s2 and s3 never hold requests together, so they share the multiplier and
  // the contribution table
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MCD_SPS_W+MCD_TIM_CLAMP_SHIFT-1:0] adm_sps_clamp_s2 =
      {adm_sps_s2, {MCD_TIM_CLAMP_SHIFT{1'b0}}} - {{MCD_TIM_CLAMP_SHIFT{1'b0}}, adm_sps_s2};
  /* verilator lint_on UNUSEDSIGNAL */
  wire adm_lane_ok_s2 = (L > 1) || !adm_lane_s2;
  wire adm_range_s2 = (adm_r_s2 >= R_MIN) && (adm_r_s2 <= R_MAX) && (adm_hb_s2 <= HB_MAX) &&
      (adm_sps_s2 >= MCD_SPS_MIN) && (adm_sps_s2 <= MCD_SPS_MAX) &&
      (adm_rolloff_s2 >= ROLLOFF_MIN) &&
      (adm_rolloff_s2 <= ROLLOFF_MAX) && (adm_mod_s2 <= MCD_MOD_8PSK) && adm_lane_ok_s2 &&
      (!adm_sync_en_s2 || ((adm_sync_t_s2 >= SYNC_T_MIN) && (adm_sync_t_s2 <= SYNC_T_MAX)));

  reg adm_vld_s3;
  reg [MCD_CH_W-1:0] adm_ch_s3;
  reg adm_range_s3;
  reg [MCD_CTL_P0_W-1:0] adm_p0_s3;
  reg [MCD_HB_W-1:0] adm_hb_s3;
  reg [MCD_CIC_R_W-1:0] adm_r_s3;
  reg [MCD_CTL_WBASE_W-1:0] adm_wbase_s3;
  reg [CW-1:0] adm_contrib_new_s3;
  reg [MCD_CIC_R_W-1:0] adm_cmt_r_s3;
  reg adm_lane_s3;
  reg adm_off_s3;
  reg adm_cmt_lane_s3;
  reg adm_cmt_en_s3;
  reg adm_hit_pre_s3;
  reg [MCD_FREQ_W-1:0] adm_dfreq_s3;
  reg [MCD_ROLLOFF_W-1:0] adm_rolloff_s3;
  reg adm_sync_en_s3;
  reg [TSW-1:0] adm_sync_t_s3;
  reg [WORD_W-1:0] adm_sync_s3;

  wire [MCD_CIC_R_W-1:0] adm_mul_r = adm_vld_s3 ? adm_r_s3 : adm_r_s2;
  wire [MCD_SPS_W-1:0] adm_mul_b = adm_vld_s3 ? {{(MCD_SPS_W - MCD_CTL_GD_TAB_W) {1'b0}}, gd2(
      adm_hb_s3
  )} : adm_sps_s2;
  wire [MCD_CTL_P0_W-1:0] adm_product = adm_mul_r * adm_mul_b;
  wire [CW-1:0] adm_contrib = adm_contrib_tab[adm_vld_s3?adm_cmt_r_s3 : adm_r_s2];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_vld_s3 <= 1'b0;
    end else begin
      adm_vld_s3 <= adm_vld_s2;
    end
  end

  always @(posedge clk) begin
    adm_ch_s3 <= adm_ch_s2;
    adm_range_s3 <= adm_range_s2;
    adm_p0_s3 <= adm_product;
    adm_hb_s3 <= adm_hb_s2;
    adm_r_s3 <= adm_r_s2;
    adm_wbase_s3 <= adm_sps_clamp_s2[MCD_SPS_FRAC+MCD_TIM_CLAMP_SHIFT+:MCD_CTL_WBASE_W];
    adm_contrib_new_s3 <= adm_contrib;
    adm_cmt_r_s3 <= adm_cmt_r_s2;
    adm_lane_s3 <= adm_lane_s2;
    adm_off_s3 <= adm_off_s2;
    adm_cmt_lane_s3 <= adm_cmt_lane_s2;
    adm_cmt_en_s3 <= adm_cmt_en_s2;
    adm_hit_pre_s3 <= adm_cmt_en_s2 & ~adm_off_s2 & (adm_lane_s2 == adm_cmt_lane_s2) & ~adm_diff_s2;
    adm_dfreq_s3 <= adm_freq_s2 - adm_cmt_freq_s2;
    adm_rolloff_s3 <= adm_rolloff_s2;
    adm_sync_en_s3 <= adm_sync_en_s2;
    adm_sync_t_s3 <= adm_sync_t_s2;
    adm_sync_s3 <= adm_set_s2[MCD_CTL_S_SYNC*WORD_W+:WORD_W];
  end

  // s4: symbol rate range, spacing, r x gd2, contribution of the old r, step magnitude
  wire [P_SHIFT_W-1:0] adm_p_s3 = {{MCD_HB_MAX{1'b0}}, adm_p0_s3} << adm_hb_s3;
  wire [MCD_CTL_R_WBASE_W-1:0] adm_r_wbase_s3 = {{MCD_CTL_WBASE_W{1'b0}}, adm_r_s3} *
      {{MCD_CIC_R_W{1'b0}}, adm_wbase_s3};
  wire [MCD_CTL_R_W_W-1:0] adm_r_w_s3 =
      {{(MCD_CTL_R_W_W - MCD_CTL_R_WBASE_W) {1'b0}}, adm_r_wbase_s3} << adm_hb_s3;
  wire [MCD_CTL_W_W-1:0] adm_w_s3 =
      {{(MCD_CTL_W_W - MCD_CTL_WBASE_W) {1'b0}}, adm_wbase_s3} << adm_hb_s3;
  wire adm_neg_s3 = adm_dfreq_s3[MCD_FREQ_W-1];
  wire [MCD_FREQ_W-1:0] adm_dfreq_abs_s3 = adm_neg_s3 ? (~adm_dfreq_s3 + 1'b1) : adm_dfreq_s3;

  // sync-word overlap, matching and differing entries at each shift
  wire [MCD_CTL_OVL_LAST:1] adm_overlap_hit_s3;
  genvar sh;
  generate
    for (sh = 1; sh <= MCD_CTL_OVL_LAST; sh = sh + 1) begin : g_ovl
      localparam integer PAIRS = WORD_W - sh;
      localparam [TSW-1:0] SPAN = PAIRS[TSW-1:0];
      wire [WORD_W-1:0] adm_same_s3 = ~((adm_sync_s3 >> sh) ^ adm_sync_s3) & ({WORD_W{1'b1}} >> sh);
      wire [TSW-1:0] adm_agree_s3 = ones(adm_same_s3);
      wire [TSW-1:0] adm_differ_s3 = SPAN - adm_agree_s3;
      assign adm_overlap_hit_s3[sh] = (adm_agree_s3 >= adm_sync_t_s3) ||
          (adm_differ_s3 >= adm_sync_t_s3);
    end
  endgenerate
  wire adm_overlap_s3 = adm_sync_en_s3 && (adm_overlap_hit_s3 != {MCD_CTL_OVL_LAST{1'b0}});

  reg adm_vld_s4;
  reg [MCD_CH_W-1:0] adm_ch_s4;
  reg adm_range_s4;
  reg adm_spacing_s4;
  reg adm_overlap_s4;
  reg [PW-1:0] adm_p_s4;
  reg [MCD_CIC_R_W-1:0] adm_r_s4;
  reg [MCD_CTL_R_GD2_W-1:0] adm_r_gd2_s4;
  reg [CW-1:0] adm_contrib_new_s4;
  reg [CW-1:0] adm_contrib_old_s4;
  reg adm_lane_s4;
  reg adm_off_s4;
  reg adm_cmt_lane_s4;
  reg adm_cmt_en_s4;
  reg adm_hit_pre_s4;
  reg adm_neg_s4;
  reg [MCD_CTL_DF_W-1:0] adm_dfreq_abs_s4;
  reg [MCD_ROLLOFF_W-1:0] adm_rolloff_s4;
  reg [MCD_HOLD_W-1:0] adm_hold_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_vld_s4 <= 1'b0;
    end else begin
      adm_vld_s4 <= adm_vld_s3;
    end
  end

  always @(posedge clk) begin
    adm_ch_s4 <= adm_ch_s3;
    adm_range_s4 <= adm_range_s3 &&
        (adm_p_s3 >= {{(P_SHIFT_W - PW) {1'b0}}, MCD_CTL_P_MIN}) &&
        (adm_p_s3 <= {{(P_SHIFT_W - PW) {1'b0}}, MCD_CTL_P_MAX});
    adm_spacing_s4 <= (adm_r_w_s3 >= MIN_SPACING);
    adm_overlap_s4 <= adm_overlap_s3;
    adm_p_s4 <= adm_p_s3[PW-1:0];
    adm_r_s4 <= adm_r_s3;
    adm_r_gd2_s4 <= adm_product[MCD_CTL_R_GD2_W-1:0];
    adm_contrib_new_s4 <= adm_contrib_new_s3;
    adm_contrib_old_s4 <= adm_cmt_en_s3 ? adm_contrib : {CW{1'b0}};
    adm_lane_s4 <= adm_lane_s3;
    adm_off_s4 <= adm_off_s3;
    adm_cmt_lane_s4 <= adm_cmt_lane_s3;
    adm_cmt_en_s4 <= adm_cmt_en_s3;
    adm_hit_pre_s4 <= adm_hit_pre_s3 &&
        (adm_dfreq_abs_s3 < ({{(MCD_FREQ_W - 1) {1'b0}}, 1'b1} << MCD_CTL_DF_W));
    adm_neg_s4 <= adm_neg_s3;
    adm_dfreq_abs_s4 <= adm_dfreq_abs_s3[MCD_CTL_DF_W-1:0];
    adm_rolloff_s4 <= adm_rolloff_s3;
    adm_hold_s4 <= (adm_w_s3 > HOLD_MAX) ? HOLD_MAX[MCD_HOLD_W-1:0] : adm_w_s3[MCD_HOLD_W-1:0];
  end

  // load threshold against the loads left by the request before
  wire [TW-1:0] adm_old_same_s4 = (adm_cmt_en_s4 && adm_cmt_lane_s4 == adm_lane_s4) ?
      {{(TW - CW) {1'b0}}, adm_contrib_old_s4} : {TW{1'b0}};
  wire [TW-1:0] adm_threshold_s4 =
      LOAD_LIMIT + adm_old_same_s4 - {{(TW - CW) {1'b0}}, adm_contrib_new_s4};

  // decision against the loads left by the previous channel
  wire [L*MCD_LOAD_W-1:0] adm_load_flat;
  wire [LANE_IDX_W-1:0] adm_lane_idx_s4 = adm_lane_s4;
  wire [MCD_LOAD_W-1:0] adm_load_s4 = adm_load_flat[adm_lane_idx_s4*MCD_LOAD_W+:MCD_LOAD_W];
  wire adm_load_ok_s4 =
      ({{(TW - MCD_LOAD_W + 2) {1'b0}}, adm_load_s4} <= {2'b00, adm_threshold_s4});
  wire adm_accept_s4 = adm_vld_s4 &
      (adm_off_s4 | (adm_range_s4 & ~adm_overlap_s4 & adm_spacing_s4 & adm_load_ok_s4));
  wire adm_refuse_s4 = adm_vld_s4 & ~adm_accept_s4;
  wire [MCD_REFUSE_W-1:0] adm_reason_s4 =
      !adm_range_s4 ? MCD_REFUSE_RANGE : adm_overlap_s4 ? MCD_REFUSE_OVERLAP :
      !adm_spacing_s4 ? MCD_REFUSE_SPACING : MCD_REFUSE_LOAD;

  genvar ln;
  generate
    for (ln = 0; ln < L; ln = ln + 1) begin : g_load
      wire [MCD_LOAD_W-1:0] adm_load_sub =
          (adm_accept_s4 && adm_contrib_old_s4 != 0 && adm_cmt_lane_s4 == ln) ?
          {{(MCD_LOAD_W - CW) {1'b0}}, adm_contrib_old_s4} : {MCD_LOAD_W{1'b0}};
      wire [MCD_LOAD_W-1:0] adm_load_add = (adm_accept_s4 && !adm_off_s4 && adm_lane_s4 == ln) ?
          {{(MCD_LOAD_W - CW) {1'b0}}, adm_contrib_new_s4} : {MCD_LOAD_W{1'b0}};
      reg [MCD_LOAD_W-1:0] adm_load_q;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          adm_load_q <= {MCD_LOAD_W{1'b0}};
        end else begin
          adm_load_q <= adm_load_q - adm_load_sub + adm_load_add;
        end
      end
      assign adm_load_flat[ln*MCD_LOAD_W+:MCD_LOAD_W] = adm_load_q;
      assign adm_lane_load[ln*MCD_LOAD_W+:MCD_LOAD_W] = adm_load_q;
    end
  endgenerate

  // matched filter load in the cycle after the decision
  reg adm_mf_load_vld_s5;
  reg [MCD_CH_W-1:0] adm_mf_load_ch_s5;
  reg [MCD_ROLLOFF_W-1:0] adm_mf_load_rolloff_s5;
  reg [MCD_LANE_W-1:0] adm_mf_load_lane_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_mf_load_vld_s5 <= 1'b0;
      adm_mf_load_ch_s5 <= {MCD_CH_W{1'b0}};
      adm_mf_load_rolloff_s5 <= {MCD_ROLLOFF_W{1'b0}};
      adm_mf_load_lane_s5 <= {MCD_LANE_W{1'b0}};
    end else begin
      adm_mf_load_vld_s5 <= adm_accept_s4 & ~adm_off_s4;
      if (adm_accept_s4 && !adm_off_s4) begin
        adm_mf_load_ch_s5 <= adm_ch_s4;
        adm_mf_load_rolloff_s5 <= adm_rolloff_s4;
        adm_mf_load_lane_s5 <= adm_lane_s4;
      end
    end
  end

  // hitless classification, steps and group delays
  wire cls_vld;
  wire [MCD_CH_W-1:0] cls_ch;
  wire cls_off;
  wire cls_lane;
  wire cls_hitless;
  wire [MCD_HOLD_W-1:0] cls_hold;
  wire [MCD_CTL_GD_Q_W-1:0] cls_gdelay;
  wire cls_step_vld;
  wire [MCD_CH_W-1:0] cls_step_ch;
  wire [MCD_CTL_MF_STEP_W-1:0] cls_step_mf;

  mcd_ctl_cls u_cls (
      .clk(clk),
      .rst_n(rst_n),
      .adm_acc_vld(adm_accept_s4),
      .adm_acc_ch(adm_ch_s4),
      .adm_acc_off(adm_off_s4),
      .adm_acc_lane(adm_lane_s4),
      .adm_acc_hit_pre(adm_hit_pre_s4),
      .adm_acc_neg(adm_neg_s4),
      .adm_acc_dfreq_abs(adm_dfreq_abs_s4),
      .adm_acc_p(adm_p_s4),
      .adm_acc_r(adm_r_s4),
      .adm_acc_r_gd2(adm_r_gd2_s4),
      .adm_acc_hold(adm_hold_s4),
      .cls_step_vld(cls_step_vld),
      .cls_step_ch(cls_step_ch),
      .cls_step_mf(cls_step_mf),
      .cls_vld(cls_vld),
      .cls_ch(cls_ch),
      .cls_off(cls_off),
      .cls_lane(cls_lane),
      .cls_hitless(cls_hitless),
      .cls_hold(cls_hold),
      .cls_gdelay(cls_gdelay)
  );

  // classified commit
  reg adm_cls_vld_s14;
  reg [MCD_CH_W-1:0] adm_cls_ch_s14;
  reg adm_cls_off_s14;
  reg adm_cls_lane_s14;
  reg adm_cls_hitless_s14;
  reg [MCD_HOLD_W-1:0] adm_cls_hold_s14;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_cls_vld_s14 <= 1'b0;
      adm_cls_ch_s14 <= {MCD_CH_W{1'b0}};
      adm_cls_off_s14 <= 1'b0;
      adm_cls_lane_s14 <= 1'b0;
      adm_cls_hitless_s14 <= 1'b0;
      adm_cls_hold_s14 <= {MCD_HOLD_W{1'b0}};
    end else begin
      adm_cls_vld_s14 <= cls_vld;
      adm_cls_ch_s14 <= cls_ch;
      adm_cls_off_s14 <= cls_off;
      adm_cls_lane_s14 <= cls_lane;
      adm_cls_hitless_s14 <= cls_hitless;
      adm_cls_hold_s14 <= cls_hold;
    end
  end

  assign ctl_mf_load_vld = adm_mf_load_vld_s5;
  assign ctl_mf_load_ch = adm_mf_load_ch_s5;
  assign ctl_mf_load_rolloff = adm_mf_load_rolloff_s5;
  assign ctl_mf_load_lane = adm_mf_load_lane_s5;
  assign adm_cls_vld = adm_cls_vld_s14;
  assign adm_cls_ch = adm_cls_ch_s14;
  assign adm_cls_off = adm_cls_off_s14;
  assign adm_cls_lane = adm_cls_lane_s14;
  assign adm_cls_hitless = adm_cls_hitless_s14;
  assign adm_cls_hold = adm_cls_hold_s14;

  // per-channel request, committed set and outcome
  genvar ch;
  generate
    for (ch = 0; ch < N; ch = ch + 1) begin : g_ch
      wire adm_hit_s4 = adm_vld_s4 && (adm_ch_s4 == ch);
      wire adm_step_hit = cls_step_vld && (cls_step_ch == ch);
      wire adm_cls_hit = cls_vld && (cls_ch == ch);
      wire adm_done_hit = adm_cls_vld_s14 && (adm_cls_ch_s14 == ch);
      reg [SW-1:0] adm_cmt_q;
      reg [MCD_REFUSE_W-1:0] adm_reason_q;
      reg adm_busy_late_q;
      reg adm_undecided_q;
      reg adm_refuse_q;
      reg adm_inflight_q;
      reg [MCD_CTL_MF_STEP_W-1:0] adm_mf_step_q;
      reg [MCD_CTL_GD_Q_W-1:0] adm_gdelay_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          adm_cmt_q <= CMT_RESET;
          adm_mf_step_q <= {MCD_CTL_MF_STEP_W{1'b0}};
          adm_gdelay_q <= {MCD_CTL_GD_Q_W{1'b0}};
          adm_reason_q <= MCD_REFUSE_NONE;
          adm_busy_late_q <= 1'b0;
          adm_undecided_q <= 1'b0;
          adm_refuse_q <= 1'b0;
          adm_inflight_q <= 1'b0;
        end else begin
          if (adm_hit_s4 && adm_accept_s4) begin
            adm_cmt_q <= adm_req_set_q;
          end
          if (adm_step_hit) begin
            adm_mf_step_q <= cls_step_mf;
          end
          if (adm_cls_hit) begin
            adm_gdelay_q <= cls_gdelay;
          end

          // a busy refusal that overtakes the decision of an earlier request is
          // shown after that decision, so STATUS follows the write order
          if (adm_busy_refused_q[ch]) begin
            adm_reason_q <= MCD_REFUSE_BUSY;
            adm_busy_late_q <= adm_undecided_q && !adm_hit_s4;
          end else if (adm_hit_s4) begin
            adm_reason_q <= adm_busy_late_q ? MCD_REFUSE_BUSY :
                adm_accept_s4 ? MCD_REFUSE_NONE : adm_reason_s4;
            adm_busy_late_q <= 1'b0;
          end
          adm_refuse_q <= adm_busy_refused_q[ch] | (adm_hit_s4 & adm_refuse_s4);

          if (adm_start[ch]) begin
            adm_undecided_q <= 1'b1;
          end else if (adm_hit_s4) begin
            adm_undecided_q <= 1'b0;
          end

          // an accepted request stays in flight until the token control holds it
          if (adm_start[ch]) begin
            adm_inflight_q <= 1'b1;
          end else if ((adm_hit_s4 && adm_refuse_s4) || adm_done_hit) begin
            adm_inflight_q <= 1'b0;
          end
        end
      end

      assign adm_cmt_flat[ch*SW+:SW] = adm_cmt_q;
      assign adm_reason[ch*MCD_REFUSE_W+:MCD_REFUSE_W] = adm_reason_q;
      assign adm_refuse_evt[ch] = adm_refuse_q;
      assign adm_inflight[ch] = adm_inflight_q;
      assign ctl_freq[ch*MCD_FREQ_W+:MCD_FREQ_W] = adm_cmt_q[MCD_CTL_S_FREQ*WORD_W+:WORD_W];
      assign ctl_cic_r[ch*MCD_CIC_R_W+:MCD_CIC_R_W] =
          adm_cmt_q[MCD_CTL_S_DECIM*WORD_W+MCD_DECIM_CIC_R_LSB+:MCD_CIC_R_W];
      assign ctl_hb[ch*MCD_HB_W+:MCD_HB_W] =
          adm_cmt_q[MCD_CTL_S_DECIM*WORD_W+MCD_DECIM_HB_LSB+:MCD_HB_W];
      assign ctl_sps[ch*MCD_SPS_W+:MCD_SPS_W] =
          adm_cmt_q[MCD_CTL_S_DECIM*WORD_W+MCD_DECIM_SPS_LSB+:MCD_SPS_W];
      assign ctl_mod[ch*MCD_MOD_W+:MCD_MOD_W] =
          adm_cmt_q[MCD_CTL_S_MODE*WORD_W+MCD_MODE_MOD_LSB+:MCD_MOD_W];
      assign ctl_sync_en[ch] = adm_cmt_q[MCD_CTL_S_MODE*WORD_W+MCD_MODE_SYNC_EN];
      assign ctl_sync_t[ch*TSW+:TSW] = adm_cmt_q[MCD_CTL_S_MODE*WORD_W+MCD_MODE_SYNC_T_LSB+:TSW];
      assign ctl_sync[ch*WORD_W+:WORD_W] = adm_cmt_q[MCD_CTL_S_SYNC*WORD_W+:WORD_W];
      assign ctl_loop[ch*WORD_W+:WORD_W] = adm_cmt_q[MCD_CTL_S_LOOP*WORD_W+:WORD_W];
      assign ctl_eq[ch*WORD_W+:WORD_W] = adm_cmt_q[MCD_CTL_S_EQ*WORD_W+:WORD_W];
      assign ctl_agc[ch*WORD_W+:WORD_W] = adm_cmt_q[MCD_CTL_S_AGC*WORD_W+:WORD_W];
      assign ctl_mf_fstep[ch*MCD_CFREQ_W+:MCD_CFREQ_W] = {
        {(MCD_CFREQ_W - MCD_CTL_MF_STEP_W) {adm_mf_step_q[MCD_CTL_MF_STEP_W-1]}}, adm_mf_step_q
      };
      assign ctl_mf_gdelay[ch*MCD_GDELAY_W+:MCD_GDELAY_W] = {
        {(MCD_GDELAY_W - MCD_CTL_GD_Q_W) {1'b0}}, adm_gdelay_q
      };
    end
  endgenerate

endmodule
