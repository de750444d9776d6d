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
  output reg adm_cls_vld;
  output reg [MCD_CH_W-1:0] adm_cls_ch;
  output reg adm_cls_off;
  output reg adm_cls_lane;
  output reg adm_cls_hitless;
  output reg [MCD_HOLD_W-1:0] adm_cls_hold;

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
  output reg ctl_mf_load_vld;
  output reg [MCD_CH_W-1:0] ctl_mf_load_ch;
  output reg [MCD_ROLLOFF_W-1:0] ctl_mf_load_rolloff;
  output reg [MCD_LANE_W-1:0] ctl_mf_load_lane;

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
  localparam [17:0] MIN_SPACING = MCD_MIN_SPACING[17:0];
  localparam [10:0] HOLD_MAX = MCD_CTL_HOLD_MAX[10:0];
  localparam integer TSW = MCD_MODE_SYNC_T_W;
  localparam [TSW-1:0] SYNC_T_MIN = MCD_SYNC_T_MIN[TSW-1:0];
  localparam [TSW-1:0] SYNC_T_MAX = MCD_SYNC_T_MAX[TSW-1:0];
  localparam [SW-1:0] CMT_RESET = {
    MCD_RST_AGC,
    MCD_RST_EQ,
    MCD_RST_SYNC,
    MCD_RST_LOOP,
    MCD_RST_MODE | 32'h8000_0000,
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
  function [5:0] ones;
    input [31:0] bits;
    reg [31:0] pair;
    reg [23:0] quad;
    reg [15:0] oct;
    reg [9:0] half;
    integer i;
    begin
      for (i = 0; i < 16; i = i + 1) begin
        pair[2*i+:2] = {1'b0, bits[2*i]} + {1'b0, bits[2*i+1]};
      end
      for (i = 0; i < 8; i = i + 1) begin
        quad[3*i+:3] = {1'b0, pair[4*i+:2]} + {1'b0, pair[4*i+2+:2]};
      end
      for (i = 0; i < 4; i = i + 1) begin
        oct[4*i+:4] = {1'b0, quad[6*i+:3]} + {1'b0, quad[6*i+3+:3]};
      end
      for (i = 0; i < 2; i = i + 1) begin
        half[5*i+:5] = {1'b0, oct[8*i+:4]} + {1'b0, oct[8*i+4+:4]};
      end
      ones = {1'b0, half[4:0]} + {1'b0, half[9:5]};
    end
  endfunction

  // load contribution ceil(4096 / R)
  wire [CW-1:0] contrib_tab[0:127];
  genvar r;
  generate
    for (r = 0; r < 128; r = r + 1) begin : g_contrib
      localparam integer VALUE = (r < MCD_CIC_R_MIN || r > MCD_CIC_R_MAX) ? 0 :
          (MCD_CTL_LOAD_UNIT + r - 1) / r;
      assign contrib_tab[r] = VALUE[CW-1:0];
    end
  endgenerate


  // request capture
  wire [N-1:0] req_busy = tok_busy | adm_inflight;
  assign adm_start = reg_commit_mask & ~req_busy;

  wire [N*SW-1:0] cmt_flat;
  reg [N-1:0] bref_q;

  // requests in write order, one stamp per write, the bits of one write in
  // ascending channel order, one request started every other cycle
  localparam integer STW = MCD_CTL_STAMP_W;
  reg [N-1:0] pend_q;
  reg [STW-1:0] head_q;
  reg [STW-1:0] tail_q;
  wire [N-1:0] head_mask;
  reg s1_vld;

  genvar q;
  generate
    for (q = 0; q < N; q = q + 1) begin : g_stamp
      reg [STW-1:0] stamp_q;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          stamp_q <= {STW{1'b0}};
        end else if (adm_start[q]) begin
          stamp_q <= tail_q;
        end
      end
      assign head_mask[q] = pend_q[q] && (stamp_q == head_q);
    end
  endgenerate

  wire s0_vld = !s1_vld && (head_mask != {N{1'b0}});
  wire [MCD_CH_W-1:0] s0_ch = lowest_index(head_mask);
  wire [N-1:0] s0_onehot = {{(N - 1) {1'b0}}, s0_vld} << s0_ch;
  wire head_done = s0_vld && ((head_mask & ~s0_onehot) == {N{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q <= {N{1'b0}};
      head_q <= {STW{1'b0}};
      tail_q <= {STW{1'b0}};
      bref_q <= {N{1'b0}};
    end else begin
      bref_q <= reg_commit_mask & req_busy;
      pend_q <= (pend_q & ~s0_onehot) | adm_start;
      if (adm_start != {N{1'b0}}) begin
        tail_q <= tail_q + 1'b1;
      end
      if (head_done) begin
        head_q <= head_q + 1'b1;
      end
    end
  end

  // s1: channel selected
  // the request bank is read in s0, or in s1 when the setup phase of a register
  // access holds the read port in s0
  reg [MCD_CH_W-1:0] s1_ch;
  reg s1_late;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_vld  <= 1'b0;
      s1_ch   <= {MCD_CH_W{1'b0}};
      s1_late <= 1'b0;
    end else begin
      s1_vld  <= s0_vld;
      s1_ch   <= s0_ch;
      s1_late <= s0_vld & reg_bank_busy;
    end
  end

  assign adm_rd_vld = (s0_vld & ~reg_bank_busy) | (s1_vld & s1_late);
  assign adm_rd_ch  = s1_vld ? s1_ch : s0_ch;

  // the mask keeps the reserved bits constant in this module
  wire [SW-1:0] bank_set = reg_req_set & MCD_CTL_SET_MASK;
  reg  [SW-1:0] s2_early_set;
  always @(posedge clk) begin
    if (s1_vld && !s1_late) begin
      s2_early_set <= bank_set;
    end
  end

  // s2: fields of the request and the committed set
  reg s2_vld;
  reg [MCD_CH_W-1:0] s2_ch;
  reg s2_late;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_vld  <= 1'b0;
      s2_ch   <= {MCD_CH_W{1'b0}};
      s2_late <= 1'b0;
    end else begin
      s2_vld  <= s1_vld;
      s2_ch   <= s1_ch;
      s2_late <= s1_late;
    end
  end

  wire [SW-1:0] s2_set = s2_late ? bank_set : s2_early_set;
  wire [SW-1:0] s2_cmt = cmt_flat[s2_ch*SW+:SW];
  wire [MCD_FREQ_W-1:0] s2_freq = s2_set[MCD_CTL_S_FREQ*32+:32];
  wire [MCD_CIC_R_W-1:0] s2_r = s2_set[MCD_CTL_S_DECIM*32+MCD_DECIM_CIC_R_LSB+:MCD_CIC_R_W];
  wire [MCD_HB_W-1:0] s2_hb = s2_set[MCD_CTL_S_DECIM*32+MCD_DECIM_HB_LSB+:MCD_HB_W];
  wire [MCD_SPS_W-1:0] s2_sps = s2_set[MCD_CTL_S_DECIM*32+MCD_DECIM_SPS_LSB+:MCD_SPS_W];
  wire [MCD_MOD_W-1:0] s2_mod = s2_set[MCD_CTL_S_MODE*32+MCD_MODE_MOD_LSB+:MCD_MOD_W];
  wire [MCD_ROLLOFF_W-1:0] s2_rolloff =
      s2_set[MCD_CTL_S_MODE*32+MCD_MODE_ROLLOFF_LSB+:MCD_ROLLOFF_W];
  wire s2_lane = s2_set[MCD_CTL_S_MODE*32+MCD_MODE_LANE];
  wire s2_off = s2_set[MCD_CTL_S_MODE*32+MCD_MODE_OFF];
  wire s2_sync_en = s2_set[MCD_CTL_S_MODE*32+MCD_MODE_SYNC_EN];
  wire [TSW-1:0] s2_sync_t = s2_set[MCD_CTL_S_MODE*32+MCD_MODE_SYNC_T_LSB+:TSW];
  wire [MCD_FREQ_W-1:0] s2_c_freq = s2_cmt[MCD_CTL_S_FREQ*32+:32];
  wire [MCD_CIC_R_W-1:0] s2_c_r = s2_cmt[MCD_CTL_S_DECIM*32+MCD_DECIM_CIC_R_LSB+:MCD_CIC_R_W];
  wire s2_c_lane = s2_cmt[MCD_CTL_S_MODE*32+MCD_MODE_LANE];
  wire s2_c_en = ~s2_cmt[MCD_CTL_S_MODE*32+MCD_MODE_OFF];
  wire s2_diff = (s2_set[SW-1:32] != s2_cmt[SW-1:32]);

  // request set for the committed copy, held from s3 to the decision in s4
  reg [SW-1:0] req_set_q;
  always @(posedge clk) begin
    if (s2_vld) begin
      req_set_q <= s2_set;
    end
  end

  // s3: field ranges, r x sps, contribution of the new r
  // s2 and s3 never hold requests together, so they share the multiplier and
  // the contribution table
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MCD_SPS_W+MCD_TIM_CLAMP_SHIFT-1:0] s2_sps_clamp =
      {s2_sps, {MCD_TIM_CLAMP_SHIFT{1'b0}}} - {{MCD_TIM_CLAMP_SHIFT{1'b0}}, s2_sps};
  /* verilator lint_on UNUSEDSIGNAL */
  wire s2_lane_ok = (L > 1) || !s2_lane;
  wire s2_range = (s2_r >= R_MIN) && (s2_r <= R_MAX) && (s2_hb <= HB_MAX) &&
      (s2_sps >= MCD_SPS_MIN) && (s2_sps <= MCD_SPS_MAX) && (s2_rolloff >= ROLLOFF_MIN) &&
      (s2_rolloff <= ROLLOFF_MAX) && (s2_mod != 2'd3) && s2_lane_ok &&
      (!s2_sync_en || ((s2_sync_t >= SYNC_T_MIN) && (s2_sync_t <= SYNC_T_MAX)));

  reg s3_vld;
  reg [MCD_CH_W-1:0] s3_ch;
  reg s3_range;
  reg [MCD_CTL_P0_W-1:0] s3_p0;
  reg [MCD_HB_W-1:0] s3_hb;
  reg [MCD_CIC_R_W-1:0] s3_r;
  reg [2:0] s3_wbase;
  reg [CW-1:0] s3_c_new;
  reg [MCD_CIC_R_W-1:0] s3_c_r;
  reg s3_lane;
  reg s3_off;
  reg s3_c_lane;
  reg s3_c_en;
  reg s3_hit_pre;
  reg [MCD_FREQ_W-1:0] s3_dfreq;
  reg [MCD_ROLLOFF_W-1:0] s3_rolloff;
  reg s3_sync_en;
  reg [TSW-1:0] s3_sync_t;
  reg [31:0] s3_sync;

  wire [MCD_CIC_R_W-1:0] mul_r = s3_vld ? s3_r : s2_r;
  wire [MCD_SPS_W-1:0] mul_b = s3_vld ? {{(MCD_SPS_W - MCD_CTL_GD_TAB_W) {1'b0}}, gd2(
      s3_hb
  )} : s2_sps;
  wire [MCD_CTL_P0_W-1:0] mul_y = mul_r * mul_b;
  wire [CW-1:0] tab_y = contrib_tab[s3_vld?s3_c_r : s2_r];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_vld <= 1'b0;
    end else begin
      s3_vld <= s2_vld;
    end
  end

  always @(posedge clk) begin
    s3_ch <= s2_ch;
    s3_range <= s2_range;
    s3_p0 <= mul_y;
    s3_hb <= s2_hb;
    s3_r <= s2_r;
    s3_wbase <= s2_sps_clamp[MCD_SPS_FRAC+MCD_TIM_CLAMP_SHIFT+:3];
    s3_c_new <= tab_y;
    s3_c_r <= s2_c_r;
    s3_lane <= s2_lane;
    s3_off <= s2_off;
    s3_c_lane <= s2_c_lane;
    s3_c_en <= s2_c_en;
    s3_hit_pre <= s2_c_en & ~s2_off & (s2_lane == s2_c_lane) & ~s2_diff;
    s3_dfreq <= s2_freq - s2_c_freq;
    s3_rolloff <= s2_rolloff;
    s3_sync_en <= s2_sync_en;
    s3_sync_t <= s2_sync_t;
    s3_sync <= s2_set[MCD_CTL_S_SYNC*32+:32];
  end

  // s4: symbol rate range, spacing, r x gd2, contribution of the old r, step magnitude
  wire [MCD_CTL_P0_W+4-1:0] s3_p = {4'd0, s3_p0} << (s3_hb & 3'd7);
  wire [9:0] s3_rwb = {3'd0, s3_r} * {7'd0, s3_wbase};
  wire [17:0] s3_rw = {8'd0, s3_rwb} << s3_hb;
  wire [10:0] s3_w = {8'd0, s3_wbase} << s3_hb;
  wire s3_neg = s3_dfreq[MCD_FREQ_W-1];
  wire [MCD_FREQ_W-1:0] s3_dabs = s3_neg ? (~s3_dfreq + 1'b1) : s3_dfreq;

  // sync-word overlap, matching and differing entries at each shift
  wire [MCD_CTL_OVL_LAST:1] s3_ovl_hit;
  genvar sh;
  generate
    for (sh = 1; sh <= MCD_CTL_OVL_LAST; sh = sh + 1) begin : g_ovl
      localparam [5:0] SPAN = 32 - sh;
      wire [31:0] same = ~((s3_sync >> sh) ^ s3_sync) & (32'hFFFF_FFFF >> sh);
      wire [ 5:0] agree = ones(same);
      wire [ 5:0] differ = SPAN - agree;
      assign s3_ovl_hit[sh] = (agree >= s3_sync_t) || (differ >= s3_sync_t);
    end
  endgenerate
  wire s3_overlap = s3_sync_en && (s3_ovl_hit != {MCD_CTL_OVL_LAST{1'b0}});

  reg s4_vld;
  reg [MCD_CH_W-1:0] s4_ch;
  reg s4_range;
  reg s4_spacing;
  reg s4_overlap;
  reg [PW-1:0] s4_p;
  reg [MCD_CIC_R_W-1:0] s4_r;
  reg [MCD_CTL_GDR_W-1:0] s4_gdr;
  reg [CW-1:0] s4_c_new;
  reg [CW-1:0] s4_c_old;
  reg s4_lane;
  reg s4_off;
  reg s4_c_lane;
  reg s4_c_en;
  reg s4_hit_pre;
  reg s4_neg;
  reg [MCD_CTL_DF_W-1:0] s4_dabs;
  reg [MCD_ROLLOFF_W-1:0] s4_rolloff;
  reg [MCD_HOLD_W-1:0] s4_hold;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_vld <= 1'b0;
    end else begin
      s4_vld <= s3_vld;
    end
  end

  always @(posedge clk) begin
    s4_ch <= s3_ch;
    s4_range <= s3_range && (s3_p >= {3'd0, MCD_CTL_P_MIN}) && (s3_p <= {3'd0, MCD_CTL_P_MAX});
    s4_spacing <= (s3_rw >= MIN_SPACING);
    s4_overlap <= s3_overlap;
    s4_p <= s3_p[PW-1:0];
    s4_r <= s3_r;
    s4_gdr <= mul_y[MCD_CTL_GDR_W-1:0];
    s4_c_new <= s3_c_new;
    s4_c_old <= s3_c_en ? tab_y : {CW{1'b0}};
    s4_lane <= s3_lane;
    s4_off <= s3_off;
    s4_c_lane <= s3_c_lane;
    s4_c_en <= s3_c_en;
    s4_hit_pre <= s3_hit_pre && (s3_dabs < (32'd1 << MCD_CTL_DF_W));
    s4_neg <= s3_neg;
    s4_dabs <= s3_dabs[MCD_CTL_DF_W-1:0];
    s4_rolloff <= s3_rolloff;
    s4_hold <= (s3_w > HOLD_MAX) ? HOLD_MAX[MCD_HOLD_W-1:0] : s3_w[MCD_HOLD_W-1:0];
  end

  // load threshold against the loads left by the request before
  wire [TW-1:0] s4_old_same = (s4_c_en && s4_c_lane == s4_lane) ?
      {{(TW - CW) {1'b0}}, s4_c_old} : {TW{1'b0}};
  wire [TW-1:0] s4_thr = LOAD_LIMIT + s4_old_same - {{(TW - CW) {1'b0}}, s4_c_new};

  // decision against the loads left by the previous channel
  wire [L*MCD_LOAD_W-1:0] load_flat;
  wire [LANE_IDX_W-1:0] s4_lane_idx = s4_lane;
  wire [MCD_LOAD_W-1:0] s4_load = load_flat[s4_lane_idx*MCD_LOAD_W+:MCD_LOAD_W];
  wire s4_load_ok = ({{(TW - MCD_LOAD_W + 2) {1'b0}}, s4_load} <= {2'b00, s4_thr});
  wire s4_accept = s4_vld & (s4_off | (s4_range & ~s4_overlap & s4_spacing & s4_load_ok));
  wire s4_refuse = s4_vld & ~s4_accept;
  wire [2:0] s4_reason = !s4_range ? MCD_REFUSE_RANGE : s4_overlap ? MCD_REFUSE_OVERLAP :
      !s4_spacing ? MCD_REFUSE_SPACING : MCD_REFUSE_LOAD;

  genvar ln;
  generate
    for (ln = 0; ln < L; ln = ln + 1) begin : g_load
      wire [MCD_LOAD_W-1:0] sub = (s4_accept && s4_c_old != 0 && s4_c_lane == ln) ?
          {{(MCD_LOAD_W - CW) {1'b0}}, s4_c_old} : {MCD_LOAD_W{1'b0}};
      wire [MCD_LOAD_W-1:0] add = (s4_accept && !s4_off && s4_lane == ln) ?
          {{(MCD_LOAD_W - CW) {1'b0}}, s4_c_new} : {MCD_LOAD_W{1'b0}};
      reg [MCD_LOAD_W-1:0] load_q;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          load_q <= {MCD_LOAD_W{1'b0}};
        end else begin
          load_q <= load_q - sub + add;
        end
      end
      assign load_flat[ln*MCD_LOAD_W+:MCD_LOAD_W] = load_q;
      assign adm_lane_load[ln*16+:16] = load_q;
    end
  endgenerate

  // matched filter load in the cycle after the decision
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_mf_load_vld <= 1'b0;
      ctl_mf_load_ch <= {MCD_CH_W{1'b0}};
      ctl_mf_load_rolloff <= {MCD_ROLLOFF_W{1'b0}};
      ctl_mf_load_lane <= {MCD_LANE_W{1'b0}};
    end else begin
      ctl_mf_load_vld <= s4_accept & ~s4_off;
      if (s4_accept && !s4_off) begin
        ctl_mf_load_ch <= s4_ch;
        ctl_mf_load_rolloff <= s4_rolloff;
        ctl_mf_load_lane <= s4_lane;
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
  wire step_vld;
  wire [MCD_CH_W-1:0] step_ch;
  wire [MCD_CTL_MF_STEP_W-1:0] step_mf;

  mcd_ctl_cls u_cls (
      .clk(clk),
      .rst_n(rst_n),
      .acc_vld(s4_accept),
      .acc_ch(s4_ch),
      .acc_off(s4_off),
      .acc_lane(s4_lane),
      .acc_hit_pre(s4_hit_pre),
      .acc_neg(s4_neg),
      .acc_dabs(s4_dabs),
      .acc_p(s4_p),
      .acc_r(s4_r),
      .acc_gdr(s4_gdr),
      .acc_hold(s4_hold),
      .step_vld(step_vld),
      .step_ch(step_ch),
      .step_mf(step_mf),
      .cls_vld(cls_vld),
      .cls_ch(cls_ch),
      .cls_off(cls_off),
      .cls_lane(cls_lane),
      .cls_hitless(cls_hitless),
      .cls_hold(cls_hold),
      .cls_gdelay(cls_gdelay)
  );

  // classified commit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_cls_vld <= 1'b0;
      adm_cls_ch <= {MCD_CH_W{1'b0}};
      adm_cls_off <= 1'b0;
      adm_cls_lane <= 1'b0;
      adm_cls_hitless <= 1'b0;
      adm_cls_hold <= {MCD_HOLD_W{1'b0}};
    end else begin
      adm_cls_vld <= cls_vld;
      adm_cls_ch <= cls_ch;
      adm_cls_off <= cls_off;
      adm_cls_lane <= cls_lane;
      adm_cls_hitless <= cls_hitless;
      adm_cls_hold <= cls_hold;
    end
  end

  // per-channel request, committed set and outcome
  genvar ch;
  generate
    for (ch = 0; ch < N; ch = ch + 1) begin : g_ch
      wire s4_hit = s4_vld && (s4_ch == ch);
      wire step_hit = step_vld && (step_ch == ch);
      wire cls_hit = cls_vld && (cls_ch == ch);
      wire done_hit = adm_cls_vld && (adm_cls_ch == ch);
      reg [SW-1:0] cmt_q;
      reg [2:0] reason_q;
      reg busy_late_q;
      reg undecided_q;
      reg refuse_q;
      reg inflight_q;
      reg [MCD_CTL_MF_STEP_W-1:0] mf_step_q;
      reg [MCD_CTL_GD_Q_W-1:0] gdelay_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cmt_q <= CMT_RESET;
          mf_step_q <= {MCD_CTL_MF_STEP_W{1'b0}};
          gdelay_q <= {MCD_CTL_GD_Q_W{1'b0}};
          reason_q <= MCD_REFUSE_NONE;
          busy_late_q <= 1'b0;
          undecided_q <= 1'b0;
          refuse_q <= 1'b0;
          inflight_q <= 1'b0;
        end else begin
          if (s4_hit && s4_accept) begin
            cmt_q <= req_set_q;
          end
          if (step_hit) begin
            mf_step_q <= step_mf;
          end
          if (cls_hit) begin
            gdelay_q <= cls_gdelay;
          end

          // a busy refusal that overtakes the decision of an earlier request is
          // shown after that decision, so STATUS follows the write order
          if (bref_q[ch]) begin
            reason_q <= MCD_REFUSE_BUSY;
            busy_late_q <= undecided_q && !s4_hit;
          end else if (s4_hit) begin
            reason_q <= busy_late_q ? MCD_REFUSE_BUSY : s4_accept ? MCD_REFUSE_NONE : s4_reason;
            busy_late_q <= 1'b0;
          end
          refuse_q <= bref_q[ch] | (s4_hit & s4_refuse);

          if (adm_start[ch]) begin
            undecided_q <= 1'b1;
          end else if (s4_hit) begin
            undecided_q <= 1'b0;
          end

          // an accepted request stays in flight until the token control holds it
          if (adm_start[ch]) begin
            inflight_q <= 1'b1;
          end else if ((s4_hit && s4_refuse) || done_hit) begin
            inflight_q <= 1'b0;
          end
        end
      end

      assign cmt_flat[ch*SW+:SW] = cmt_q;
      assign adm_reason[ch*3+:3] = reason_q;
      assign adm_refuse_evt[ch] = refuse_q;
      assign adm_inflight[ch] = inflight_q;
      assign ctl_freq[ch*MCD_FREQ_W+:MCD_FREQ_W] = cmt_q[MCD_CTL_S_FREQ*32+:32];
      assign ctl_cic_r[ch*MCD_CIC_R_W+:MCD_CIC_R_W] =
          cmt_q[MCD_CTL_S_DECIM*32+MCD_DECIM_CIC_R_LSB+:MCD_CIC_R_W];
      assign ctl_hb[ch*MCD_HB_W+:MCD_HB_W] = cmt_q[MCD_CTL_S_DECIM*32+MCD_DECIM_HB_LSB+:MCD_HB_W];
      assign ctl_sps[ch*MCD_SPS_W+:MCD_SPS_W] =
          cmt_q[MCD_CTL_S_DECIM*32+MCD_DECIM_SPS_LSB+:MCD_SPS_W];
      assign ctl_mod[ch*MCD_MOD_W+:MCD_MOD_W] =
          cmt_q[MCD_CTL_S_MODE*32+MCD_MODE_MOD_LSB+:MCD_MOD_W];
      assign ctl_sync_en[ch] = cmt_q[MCD_CTL_S_MODE*32+MCD_MODE_SYNC_EN];
      assign ctl_sync_t[ch*TSW+:TSW] = cmt_q[MCD_CTL_S_MODE*32+MCD_MODE_SYNC_T_LSB+:TSW];
      assign ctl_sync[ch*32+:32] = cmt_q[MCD_CTL_S_SYNC*32+:32];
      assign ctl_loop[ch*32+:32] = cmt_q[MCD_CTL_S_LOOP*32+:32];
      assign ctl_eq[ch*32+:32] = cmt_q[MCD_CTL_S_EQ*32+:32];
      assign ctl_agc[ch*32+:32] = cmt_q[MCD_CTL_S_AGC*32+:32];
      assign ctl_mf_fstep[ch*32+:32] = {
        {(32 - MCD_CTL_MF_STEP_W) {mf_step_q[MCD_CTL_MF_STEP_W-1]}}, mf_step_q
      };
      assign ctl_mf_gdelay[ch*8+:8] = {{(8 - MCD_CTL_GD_Q_W) {1'b0}}, gdelay_q};
    end
  endgenerate

endmodule
