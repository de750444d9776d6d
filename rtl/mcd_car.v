module mcd_car #(
    parameter integer NUM_CHANNELS = 8
) (
    clk,
    rst_n,
    eq_vld,
    eq_hdr,
    eq_i,
    eq_q,
    eq_mf_i,
    eq_mf_q,
    ctl_mod,
    ctl_loop,
    ctl_sync,
    ctl_sync_en,
    ctl_sync_t,
    ctl_mf_fstep,
    ctl_hb,
    ctl_sps,
    car_vld,
    car_hdr,
    car_i,
    car_q,
    car_lock,
    car_carlock,
    car_track,
    car_slip,
    car_fb_vld,
    car_fb_ch,
    car_fb_sym,
    car_fb_err_i,
    car_fb_err_q,
    car_fb_track,
    car_fb_rcnt,
    car_est_vld,
    car_est_ch,
    car_est_rcnt,
    car_est_sym,
    car_est_freq,
    car_est_acq
);

  `include "mcd_defs.vh"
  `include "mcd_regs.vh"
  `include "mcd_car_defs.vh"

  input wire clk;
  input wire rst_n;

  // lane input
  input wire eq_vld;
  input wire [MCD_HDR_W-1:0] eq_hdr;
  input wire [MCD_SW-1:0] eq_i;
  input wire [MCD_SW-1:0] eq_q;
  input wire [MCD_SW-1:0] eq_mf_i;
  input wire [MCD_SW-1:0] eq_mf_q;

  // committed configuration
  input wire [NUM_CHANNELS*MCD_MOD_W-1:0] ctl_mod;
  input wire [NUM_CHANNELS*MCD_REG_W-1:0] ctl_loop;
  input wire [NUM_CHANNELS*MCD_REG_W-1:0] ctl_sync;
  input wire [NUM_CHANNELS-1:0] ctl_sync_en;
  input wire [NUM_CHANNELS*CAR_SYNC_T_W-1:0] ctl_sync_t;
  input wire [NUM_CHANNELS*MCD_CFREQ_W-1:0] ctl_mf_fstep;
  input wire [NUM_CHANNELS*MCD_HB_W-1:0] ctl_hb;
  input wire [NUM_CHANNELS*MCD_SPS_W-1:0] ctl_sps;

  // symbol output
  output wire car_vld;
  output wire [MCD_HDR_W-1:0] car_hdr;
  output wire [MCD_SW-1:0] car_i;
  output wire [MCD_SW-1:0] car_q;
  output wire car_lock;
  output wire car_carlock;
  output wire car_track;
  output wire car_slip;

  // feedback to the equalizer
  output wire car_fb_vld;
  output wire [MCD_CH_W-1:0] car_fb_ch;
  output wire [MCD_FB_SYM_W-1:0] car_fb_sym;
  output wire [MCD_SW-1:0] car_fb_err_i;
  output wire [MCD_SW-1:0] car_fb_err_q;
  output wire car_fb_track;
  output wire [MCD_RCNT_W-1:0] car_fb_rcnt;

  // coarse frequency estimate to the matched filter
  output wire car_est_vld;
  output wire [MCD_CH_W-1:0] car_est_ch;
  output wire [MCD_RCNT_W-1:0] car_est_rcnt;
  output wire [MCD_FB_SYM_W-1:0] car_est_sym;
  output wire [MCD_CFREQ_W-1:0] car_est_freq;
  output wire car_est_acq;

  localparam integer N = NUM_CHANNELS;
  localparam integer AW = (N > 1) ? $clog2(N) : 1;
  localparam integer CAR_ROT_LSB = CAR_PHASE_W - CAR_INDEX_W;
  localparam integer CAR_SET_W = CAR_SYNC_SET_W + MCD_MOD_W;
  localparam integer SPS_INT_LSB = MCD_SPS_W - 3;
  localparam integer SPS_BIN_LSB = SPS_INT_LSB - CAR_DROOP_BIN_W;

  // input item, the channel bits above the build's channel count are zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MCD_CH_W-1:0] car_ch_s0 = eq_hdr[MCD_HDR_CH_LSB+:MCD_CH_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [AW-1:0] car_idx_s0 = car_ch_s0[AW-1:0];
  wire [MCD_EPOCH_W-1:0] car_epoch_s0 = eq_hdr[MCD_HDR_EPOCH_LSB+:MCD_EPOCH_W];
  wire car_tok_s0 = eq_vld & eq_hdr[MCD_HDR_TOK];
  wire car_ontime_s0 = eq_vld & eq_hdr[MCD_HDR_ONTIME];

  // per-channel active set, epoch and pending flags
  reg [N-1:0] car_act_vld_q;
  reg [N*CAR_LOOP_ACT_W-1:0] car_act_loop_q;
  // the active epoch is read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  reg [N*MCD_EPOCH_W-1:0] car_act_epoch_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [N-1:0] car_pend_tok_q;
  reg [N-1:0] car_pend_flush_q;
  reg [N-1:0] car_pend_restart_q;
  reg [N*CAR_DROOP_W-1:0] car_act_droop_q;

  wire [CAR_SYNC_SET_W-1:0] car_sync_new_s0 = {
    ctl_sync_t[car_idx_s0*CAR_SYNC_T_W+:CAR_SYNC_T_W],
    ctl_sync_en[car_idx_s0],
    ctl_sync[car_idx_s0*CAR_SYNC_WORD_W+:CAR_SYNC_WORD_W]
  };
  wire [CAR_SET_W-1:0] car_set_new_s0 = {ctl_mod[car_idx_s0*MCD_MOD_W+:MCD_MOD_W], car_sync_new_s0};

  // droop correction of the committed set, unity gain and no term unless hb = 0
  // and 2 <= SPS < 4
  wire [MCD_HB_W-1:0] car_hb_new_s0 = ctl_hb[car_idx_s0*MCD_HB_W+:MCD_HB_W];
  wire [2:0] car_sps_int_s0 = ctl_sps[car_idx_s0*MCD_SPS_W+SPS_INT_LSB+:3];
  wire [CAR_DROOP_BIN_W-1:0] car_bin_s0 = ctl_sps[car_idx_s0*MCD_SPS_W+SPS_BIN_LSB+:CAR_DROOP_BIN_W];
  wire car_droop_on_s0 = (car_hb_new_s0 == {MCD_HB_W{1'b0}}) && (car_sps_int_s0 == 3'd1);
  wire [CAR_DROOP_W-1:0] car_droop_rom_s0;

  mcd_car_droop_rom u_droop_rom (
      .addr({ctl_mod[car_idx_s0*MCD_MOD_W+:MCD_MOD_W], car_bin_s0}),
      .data(car_droop_rom_s0)
  );

  wire [CAR_DROOP_W-1:0] car_droop_new_s0 = car_droop_on_s0 ? car_droop_rom_s0 :
      {CAR_DROOP_UNITY, {CAR_DROOP_TERM_W{1'b0}}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      car_act_vld_q   <= {N{1'b0}};
      car_act_loop_q  <= {N * CAR_LOOP_ACT_W{1'b0}};
      car_act_epoch_q <= {N * MCD_EPOCH_W{1'b0}};
      car_act_droop_q <= {N * CAR_DROOP_W{1'b0}};
    end else if (car_tok_s0) begin
      car_act_vld_q[car_idx_s0] <= 1'b1;
      car_act_loop_q[car_idx_s0*CAR_LOOP_ACT_W+:CAR_LOOP_ACT_W] <= {
        ctl_loop[car_idx_s0*32+MCD_LOOP_GEAR_LSB+:8], ctl_loop[car_idx_s0*32+:8]
      };
      car_act_epoch_q[car_idx_s0*MCD_EPOCH_W+:MCD_EPOCH_W] <= car_epoch_s0;
      car_act_droop_q[car_idx_s0*CAR_DROOP_W+:CAR_DROOP_W] <= car_droop_new_s0;
    end
  end

  // Modulation and sync set in a RAM, read in cycle 0 for cycle 1, where every
  // reader takes them. An item with tok uses the committed set it latches and
  // writes in cycle 1, before the next item of its channel reads. A channel
  // without a token since reset reads zeros, as from a reset register.
  reg car_set_we_s1;
  reg car_set_tok_s1;
  reg car_set_vld_s1;
  reg [AW-1:0] car_set_idx_s1;
  reg [CAR_SET_W-1:0] car_set_new_s1;
  wire [CAR_SET_W-1:0] car_set_rdata_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      car_set_we_s1 <= 1'b0;
    end else begin
      car_set_we_s1 <= car_tok_s0;
    end
  end

  always @(posedge clk) begin
    car_set_tok_s1 <= eq_hdr[MCD_HDR_TOK];
    car_set_vld_s1 <= car_act_vld_q[car_idx_s0];
    car_set_idx_s1 <= car_idx_s0;
    car_set_new_s1 <= car_set_new_s0;
  end

  mcd_ram_1r1w #(
      .DW(CAR_SET_W),
      .DEPTH(N)
  ) u_set_ram (
      .clk(clk),
      .we(car_set_we_s1),
      .waddr(car_set_idx_s1),
      .wdata(car_set_new_s1),
      .re(eq_vld),
      .raddr(car_idx_s0),
      .rdata(car_set_rdata_s1)
  );

  wire [CAR_SET_W-1:0] car_set_s1 = car_set_tok_s1 ? car_set_new_s1 :
      car_set_vld_s1 ? car_set_rdata_s1 : {CAR_SET_W{1'b0}};
  wire [MCD_MOD_W-1:0] car_mod_s1 = car_set_s1[CAR_SYNC_SET_W+:MCD_MOD_W];
  wire [CAR_SYNC_SET_W-1:0] car_sync_set_s1 = car_set_s1[CAR_SYNC_SET_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      car_pend_tok_q <= {N{1'b0}};
      car_pend_flush_q <= {N{1'b0}};
      car_pend_restart_q <= {N{1'b0}};
    end else if (eq_vld) begin
      if (eq_hdr[MCD_HDR_ONTIME]) begin
        car_pend_tok_q[car_idx_s0] <= 1'b0;
        car_pend_flush_q[car_idx_s0] <= 1'b0;
        car_pend_restart_q[car_idx_s0] <= 1'b0;
      end else begin
        car_pend_tok_q[car_idx_s0] <= car_pend_tok_q[car_idx_s0] | eq_hdr[MCD_HDR_TOK];
        car_pend_flush_q[car_idx_s0] <= car_pend_flush_q[car_idx_s0] | eq_hdr[MCD_HDR_FLUSH];
        car_pend_restart_q[car_idx_s0] <= car_pend_restart_q[car_idx_s0] | eq_hdr[MCD_HDR_RESTART];
      end
    end
  end

  // effective flags and set of an on-time item
  wire car_eff_tok_s0 = eq_hdr[MCD_HDR_TOK] | car_pend_tok_q[car_idx_s0];
  wire car_eff_flush_s0 = eq_hdr[MCD_HDR_FLUSH] | car_pend_flush_q[car_idx_s0];
  wire car_eff_restart_s0 = eq_hdr[MCD_HDR_RESTART] | car_pend_restart_q[car_idx_s0];
  wire [MCD_HDR_W-1:0] car_hdr_s0 = {
    eq_hdr[MCD_HDR_W-1:MCD_HDR_ONTIME], car_eff_restart_s0, car_eff_flush_s0, car_eff_tok_s0
  };

  wire [CAR_LOOP_ACT_W-1:0] car_loop_s0 = eq_hdr[MCD_HDR_TOK] ? {
    ctl_loop[car_idx_s0*32+MCD_LOOP_GEAR_LSB+:8], ctl_loop[car_idx_s0*32+:8]
  } : car_act_loop_q[car_idx_s0*CAR_LOOP_ACT_W+:CAR_LOOP_ACT_W];

  wire [CAR_DROOP_W-1:0] car_droop_s0 = eq_hdr[MCD_HDR_TOK] ? car_droop_new_s0 :
      car_act_droop_q[car_idx_s0*CAR_DROOP_W+:CAR_DROOP_W];
  wire signed [MCD_SW:0] car_xsum_s0 = $signed(
      {eq_i[MCD_SW-1], eq_i}
  ) + $signed(
      {eq_q[MCD_SW-1], eq_q}
  );

  // restart count of every item with flush
  reg [MCD_RCNT_W-1:0] car_rcnt_q[0:N-1];
  reg [MCD_RCNT_W-1:0] car_rcnt_pipe[1:9];
  wire [MCD_RCNT_W-1:0] car_rcnt_s0 = car_rcnt_q[car_idx_s0] + {
    {(MCD_RCNT_W - 1) {1'b0}}, eq_hdr[MCD_HDR_FLUSH]
  };
  integer channel;
  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (channel = 0; channel < N; channel = channel + 1) begin
        car_rcnt_q[channel] <= {MCD_RCNT_W{1'b0}};
      end
    end else if (eq_vld && eq_hdr[MCD_HDR_FLUSH]) begin
      car_rcnt_q[car_idx_s0] <= car_rcnt_s0;
    end
  end

  always @(posedge clk) begin
    car_rcnt_pipe[1] <= car_rcnt_s0;
    for (stage = 2; stage <= 9; stage = stage + 1) begin
      car_rcnt_pipe[stage] <= car_rcnt_pipe[stage-1];
    end
  end

  wire [MCD_RCNT_W-1:0] car_rcnt_s9 = car_rcnt_pipe[9];

  // droop gain for the estimator and droop term for the status stages
  reg [CAR_DROOP_GAIN_W-1:0] car_gain_s1;
  reg [CAR_DROOP_TERM_W-1:0] car_term_pipe[1:6];

  always @(posedge clk) begin
    car_gain_s1 <= car_droop_s0[CAR_DROOP_TERM_W+:CAR_DROOP_GAIN_W];
    car_term_pipe[1] <= car_droop_s0[CAR_DROOP_TERM_W-1:0];
    for (stage = 2; stage <= 6; stage = stage + 1) begin
      car_term_pipe[stage] <= car_term_pipe[stage-1];
    end
  end

  // loop context
  wire [CAR_LOOP_CTX_W-1:0] car_loop_rdata_s1;
  wire car_loop_we_s7;
  wire [AW-1:0] car_loop_waddr_s7;
  wire [CAR_LOOP_CTX_W-1:0] car_loop_wdata_s7;

  mcd_ram_1r1w #(
      .DW(CAR_LOOP_CTX_W),
      .DEPTH(N)
  ) u_loop_ram (
      .clk(clk),
      .we(car_loop_we_s7),
      .waddr(car_loop_waddr_s7),
      .wdata(car_loop_wdata_s7),
      .re(car_ontime_s0),
      .raddr(car_idx_s0),
      .rdata(car_loop_rdata_s1)
  );

  // stages 1 to 5, sine lookup and derotator
  wire signed [CAR_COEF_W-1:0] car_cos_s5;
  wire signed [CAR_COEF_W-1:0] car_sin_s5;
  wire [CAR_FREQ_W-1:0] car_freq_s5;
  wire [MCD_HDR_W-1:0] car_hdr_s5;
  wire [CAR_LOOP_ACT_W-1:0] car_loop_s5;
  wire [MCD_MOD_W-1:0] car_mod_s5;
  wire [CAR_PHASE_W-1:0] car_phase_next_s5;
  wire [CAR_SYM_W-1:0] car_sym_s5;
  wire [CAR_SYNC_SET_W-1:0] car_sync_set_s5;
  wire car_vld_s5;
  wire signed [MCD_SW-1:0] car_xi_s5;
  wire signed [MCD_SW-1:0] car_xq_s5;
  wire [MCD_SW-1:0] car_yi_s5;
  wire [MCD_SW-1:0] car_yq_s5;

  mcd_car_front u_front (
      .clk(clk),
      .rst_n(rst_n),
      .car_hdr_s0(car_hdr_s0),
      .car_loop_rdata_s1(car_loop_rdata_s1),
      .car_loop_s0(car_loop_s0),
      .car_mod_s1(car_mod_s1),
      .car_ontime_s0(car_ontime_s0),
      .car_sync_set_s1(car_sync_set_s1),
      .car_xsum_s0(car_xsum_s0),
      .eq_i(eq_i),
      .eq_q(eq_q),
      .car_cos_s5(car_cos_s5),
      .car_sin_s5(car_sin_s5),
      .car_freq_s5(car_freq_s5),
      .car_hdr_s5(car_hdr_s5),
      .car_loop_s5(car_loop_s5),
      .car_mod_s5(car_mod_s5),
      .car_phase_next_s5(car_phase_next_s5),
      .car_sym_s5(car_sym_s5),
      .car_sync_set_s5(car_sync_set_s5),
      .car_vld_s5(car_vld_s5),
      .car_xi_s5(car_xi_s5),
      .car_xq_s5(car_xq_s5),
      .car_yi_s5(car_yi_s5),
      .car_yq_s5(car_yq_s5)
  );

  // status context with the sync fields and the correlator counts, read in
  // cycle 5 and written in cycle 9
  wire [CAR_CTX_W-1:0] car_ctx_rdata_s6;
  wire car_st_we_s9;
  wire [AW-1:0] car_st_waddr_s9;
  wire [CAR_ST_W-1:0] car_st_wdata_s9;
  wire [CAR_SY_W-1:0] car_sy_wdata_s9;
  wire [CAR_SYNC_COUNTS_W-1:0] car_count_wdata_s9;
  wire [CAR_SYNC_BEST_W-1:0] car_best_wdata_s9;
  wire [CAR_FR_W-1:0] car_frame_new_s9;
  wire car_keep_s9;
  wire [CAR_FR_W-1:0] car_frame_wdata_s9 = {
    car_frame_new_s9[CAR_FR_W-1:CAR_FR_LOCK+1], car_keep_s9 && car_frame_new_s9[CAR_FR_LOCK]
  };

  mcd_ram_1r1w #(
      .DW(CAR_CTX_W),
      .DEPTH(N)
  ) u_status_ram (
      .clk(clk),
      .we(car_st_we_s9),
      .waddr(car_st_waddr_s9),
      .wdata({
        car_frame_wdata_s9, car_best_wdata_s9, car_count_wdata_s9, car_sy_wdata_s9, car_st_wdata_s9
      }),
      .re(car_vld_s5),
      .raddr(car_hdr_s5[MCD_HDR_CH_LSB+:AW]),
      .rdata(car_ctx_rdata_s6)
  );

  // stages 6 and 7, decision and phase error
  wire car_pos_i_s7;
  wire car_pos_q_s7;
  wire [2:0] car_dec_s7;
  wire [CAR_ERR_W-1:0] car_e_s7;
  wire [MCD_SW-1:0] car_rad_s7;

  mcd_car_pd u_detector (
      .clk(clk),
      .car_yi_s5(car_yi_s5),
      .car_yq_s5(car_yq_s5),
      .car_mod_s5(car_mod_s5),
      .car_pos_i_s7(car_pos_i_s7),
      .car_pos_q_s7(car_pos_q_s7),
      .car_dec_s7(car_dec_s7),
      .car_e_s7(car_e_s7),
      .car_rad_s7(car_rad_s7)
  );

  reg car_vld_s6;
  reg [MCD_HDR_W-1:0] car_hdr_s6;
  reg [MCD_MOD_W-1:0] car_mod_s6;
  reg [CAR_LOOP_ACT_W-1:0] car_loop_s6;
  reg [CAR_SYNC_SET_W-1:0] car_sync_set_s6;
  reg [CAR_PHASE_W-1:0] car_phase_next_s6;
  reg [CAR_FREQ_W-1:0] car_freq_s6;
  reg [CAR_SYM_W-1:0] car_sym_s6;
  reg signed [CAR_COEF_W-1:0] car_cos_s6;
  reg signed [CAR_COEF_W-1:0] car_sin_s6;
  reg signed [MCD_SW-1:0] car_xi_s6;
  reg signed [MCD_SW-1:0] car_xq_s6;
  reg signed [MCD_SW-1:0] car_yi_s6;
  reg signed [MCD_SW-1:0] car_yq_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      car_vld_s6 <= 1'b0;
    end else begin
      car_vld_s6 <= car_vld_s5;
    end
  end

  always @(posedge clk) begin
    car_hdr_s6 <= car_hdr_s5;
    car_mod_s6 <= car_mod_s5;
    car_loop_s6 <= car_loop_s5;
    car_sync_set_s6 <= car_sync_set_s5;
    car_phase_next_s6 <= car_phase_next_s5;
    car_freq_s6 <= car_freq_s5;
    car_sym_s6 <= car_sym_s5;
    car_cos_s6 <= car_cos_s5;
    car_sin_s6 <= car_sin_s5;
    car_xi_s6 <= car_xi_s5;
    car_xq_s6 <= car_xq_s5;
    car_yi_s6 <= car_yi_s5;
    car_yq_s6 <= car_yq_s5;
  end

  // feedback terms, the decided point turned back is one of these at the radius.
  // the bits below the feedback lsb and the sign copies above it are dropped.
  wire signed [CAR_COEF_W-1:0] car_cps_s6 = car_cos_s6 + car_sin_s6;
  wire signed [CAR_COEF_W-1:0] car_smc_s6 = car_sin_s6 - car_cos_s6;
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [CAR_FB_PROD_W-1:0] car_fb_kcps_s6 = car_cps_s6 * CAR_FB_KDIAG;
  wire signed [CAR_FB_PROD_W-1:0] car_fb_ksmc_s6 = car_smc_s6 * CAR_FB_KDIAG;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [CAR_FB_TERM_W-1:0] car_fbt_c_s6 = {
    {(CAR_FB_TERM_W - CAR_COEF_W - CAR_FB_RADIUS_SHIFT) {car_cos_s6[CAR_COEF_W-1]}},
    car_cos_s6,
    {CAR_FB_RADIUS_SHIFT{1'b0}}
  };
  wire signed [CAR_FB_TERM_W-1:0] car_fbt_s_s6 = {
    {(CAR_FB_TERM_W - CAR_COEF_W - CAR_FB_RADIUS_SHIFT) {car_sin_s6[CAR_COEF_W-1]}},
    car_sin_s6,
    {CAR_FB_RADIUS_SHIFT{1'b0}}
  };

  // status of the channel before this symbol
  wire car_tok_s6 = car_hdr_s6[MCD_HDR_TOK];
  wire car_flush_s6 = car_hdr_s6[MCD_HDR_FLUSH];
  wire [CAR_CTX_W-1:0] car_ctx_s6 = car_flush_s6 ? {CAR_CTX_W{1'b0}} : car_ctx_rdata_s6;
  wire [CAR_ST_W-1:0] car_st_s6 = car_ctx_s6[CAR_ST_W-1:0];
  wire [CAR_SY_W-1:0] car_sy_s6 = car_ctx_s6[CAR_CTX_SY_LSB+:CAR_SY_W];
  wire car_track_s6 = car_st_s6[CAR_ST_TRACK];
  wire [CAR_COUNT_W-1:0] car_count_s6 = car_st_s6[CAR_ST_COUNT_LSB+:CAR_COUNT_W];
  wire car_run_s6 = car_st_s6[CAR_ST_RUN];
  wire [CAR_COPY_W-1:0] car_copy_s6 = car_st_s6[CAR_ST_COPY_LSB+:CAR_COPY_W];
  wire [CAR_FINE_W-1:0] car_fine_s6 = car_st_s6[CAR_ST_FINE_LSB+:CAR_FINE_W];

  // acquisition count and its events
  wire car_8psk_s6 = (car_mod_s6 != MCD_MOD_BPSK) && (car_mod_s6 != MCD_MOD_QPSK);
  wire [CAR_COUNT_W-1:0] car_close_s6 = car_8psk_s6 ? CAR_EST_CLOSE_8PSK[CAR_COUNT_W-1:0] :
      CAR_EST_CLOSE_BQ[CAR_COUNT_W-1:0];
  wire [CAR_COUNT_W-1:0] car_rel_s6 = car_count_s6 - car_close_s6;
  // only a QPSK loop takes the second estimate
  wire car_recheck_s6 = car_run_s6 && !car_track_s6 && (car_mod_s6 == MCD_MOD_QPSK);
  wire car_recheck_step_s6 = car_recheck_s6 && (car_rel_s6 > CAR_RECHECK_STEP[CAR_COUNT_W-1:0]) &&
      (car_rel_s6 <= CAR_RECHECK_STEP_LAST[CAR_COUNT_W-1:0]);
  wire car_step_s6 = car_recheck_step_s6 || (!car_run_s6 &&
      (car_rel_s6 >= CAR_STEP_FIRST[CAR_COUNT_W-1:0]) &&
      (car_rel_s6 <= CAR_SEND_OFFSET[CAR_COUNT_W-1:0]));
  wire [CAR_KIND_W-1:0] car_kind_s6 = car_rel_s6[CAR_KIND_W-1:0] - (car_run_s6 ?
      CAR_RECHECK_STEP[CAR_KIND_W-1:0] : CAR_STEP_FIRST[CAR_KIND_W-1:0]);

  // the second estimate refines from zero
  wire car_recheck_start_s6 = car_recheck_step_s6 && (car_kind_s6 == CAR_ANG_P1);

  // An incoherent loop that disagrees with the second estimate r takes it as its
  // integrator. The test and the new F are formed here to keep cycle 7 short.
  wire [1:0] car_m_s6 = (car_mod_s6 == MCD_MOD_BPSK) ? 2'd1 : (car_mod_s6 == MCD_MOD_QPSK) ? 2'd2 :
      2'd3;
  wire signed [CAR_AGREE_W-1:0] car_resid_s6 = $signed(
      {{(CAR_AGREE_W - CAR_FINE_W) {car_fine_s6[CAR_FINE_W-1]}}, car_fine_s6}
  ) <<< (5'd16 - {3'd0, car_m_s6});
  wire signed [CAR_AGREE_W-1:0] car_dev_s6 = $signed(
      {{2{car_freq_s6[CAR_FREQ_W-1]}}, car_freq_s6[CAR_FREQ_W-1:CAR_FREQ_FRAC]}
  ) + car_resid_s6;
  wire signed [CAR_AGREE_W-1:0] car_dev_max_s6 = CAR_RECHECK_DEV;
  wire car_far_s6 = (car_dev_s6 > car_dev_max_s6) || (car_dev_s6 < -car_dev_max_s6);
  wire car_preload_s6 = car_recheck_s6 && car_st_s6[CAR_ST_INCOH] && car_far_s6 &&
      (car_rel_s6 == CAR_RECHECK_LOAD[CAR_COUNT_W-1:0]);
  wire [CAR_PHASE_W-1:0] car_resid_neg_s6 = -car_resid_s6[CAR_PHASE_W-1:0];
  wire car_block_s6 = car_8psk_s6 ? (car_count_s6[10:0] == CAR_CHECK_OFFSET[10:0]) :
      (car_count_s6[9:0] == CAR_CHECK_OFFSET[9:0]);
  wire car_check_s6 = car_run_s6 && car_block_s6;

  // angle words of the estimator
  wire [11:0] car_angle_s7;

  // hitless step into the coarse copy. The committed step is read here rather
  // than latched, because mcd_ctl holds the committed set until the token has
  // left the lane.
  wire [CAR_COPY_W-1:0] car_fstep_s6 = ctl_mf_fstep[car_hdr_s6[MCD_HDR_CH_LSB+:AW]*32+:32];
  wire [CAR_COPY_W-1:0] car_copy_step_s6 = car_copy_s6 +
      ((car_tok_s6 && !car_flush_s6) ? car_fstep_s6 : {CAR_COPY_W{1'b0}});

  // droop term of the coarse copy before the hitless step, in 2^-32 cycles per symbol
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [CAR_COPY_W+CAR_DROOP_TERM_W:0] car_droop_prod_s6 = $signed(
      car_copy_s6
  ) * $signed(
      {1'b0, car_term_pipe[6]}
  );
  /* verilator lint_on UNUSEDSIGNAL */

  // gain code of the gear shift, CAR_ACQ while the loop is held
  wire [CAR_CODE_W-1:0] car_code_s6 = car_run_s6 ? car_st_s6[CAR_ST_CODE_LSB+:CAR_CODE_W] :
      car_loop_s6[MCD_LOOP_CAR_ACQ_LSB+:CAR_CODE_W];

  // sync-word correlator
  wire car_sync_en_s6 = car_sync_set_s6[CAR_SYNC_EN_BIT];
  wire [4:0] car_fill_s6 = car_st_s6[CAR_ST_FILL_LSB+:CAR_FILL_W];
  wire [2:0] car_index_s7;
  wire car_find_s7;
  wire [2:0] car_rot_s7;
  wire car_sync_turn_s7;
  wire car_sync_slip_s7;
  wire car_hit_s7;
  wire car_prev_vld_new_s7;
  wire [2:0] car_prev_rot_new_s7;
  wire [CAR_SYNC_HIST_W-1:0] car_hist_s7;
  wire car_rise_s7;

  mcd_car_sync u_sync (
      .clk(clk),
      .sync_count_s6(car_ctx_s6[CAR_CTX_COUNT_LSB+:CAR_SYNC_COUNTS_W]),
      .sync_best_s6(car_ctx_s6[CAR_CTX_BEST_LSB+:CAR_SYNC_BEST_W]),
      .sync_word_s6(car_sync_set_s6[CAR_SYNC_WORD_W-1:0]),
      .sync_mod_s6(car_mod_s6),
      .sync_thresh_s6(car_sync_set_s6[CAR_SYNC_T_LSB+:CAR_SYNC_T_W]),
      .sync_full_s6(car_run_s6 && car_sync_en_s6 && (car_fill_s6 == 5'd31)),
      .sync_word_lock_s6(car_st_s6[CAR_ST_WORD]),
      .sync_seen_s6(car_st_s6[CAR_ST_SEEN]),
      .sync_lock_s6(car_st_s6[CAR_ST_LOCK]),
      .sync_prev_vld_s6(car_st_s6[CAR_ST_PREV_VALID]),
      .sync_prev_rot_s6(car_st_s6[CAR_ST_PREV_LSB+:CAR_INDEX_W]),
      .sync_frame_s6(car_ctx_s6[CAR_CTX_FRAME_LSB+:CAR_FR_W]),
      .sync_hist_s7(car_hist_s7),
      .sync_index_s7(car_index_s7),
      .sync_rise_s7(car_rise_s7),
      .sync_find_s7(car_find_s7),
      .sync_rot_s7(car_rot_s7),
      .sync_turn_s7(car_sync_turn_s7),
      .sync_slip_s7(car_sync_slip_s7),
      .sync_hit_s7(car_hit_s7),
      .sync_prev_vld_new_s7(car_prev_vld_new_s7),
      .sync_prev_rot_new_s7(car_prev_rot_new_s7),
      .sync_count_new_s9(car_count_wdata_s9),
      .sync_best_new_s9(car_best_wdata_s9),
      .sync_frame_new_s9(car_frame_new_s9)
  );

  reg car_vld_s7;
  reg [MCD_HDR_W-1:0] car_hdr_s7;
  reg [MCD_MOD_W-1:0] car_mod_s7;
  reg [7:0] car_gear_s7;
  reg [CAR_PHASE_W-1:0] car_phase_next_s7;
  reg [CAR_FREQ_W-1:0] car_freq_s7;
  reg signed [CAR_FB_TERM_W-1:0] car_fbt_c_s7;
  reg signed [CAR_FB_TERM_W-1:0] car_fbt_s_s7;
  reg signed [CAR_FB_TERM_W-1:0] car_fbt_cps_s7;
  reg signed [CAR_FB_TERM_W-1:0] car_fbt_smc_s7;
  reg signed [MCD_SW-1:0] car_xi_s7;
  reg signed [MCD_SW-1:0] car_xq_s7;
  reg signed [MCD_SW-1:0] car_yi_s7;
  reg signed [MCD_SW-1:0] car_yq_s7;
  reg [CAR_CODE_W-1:0] car_code_s7;
  reg [2*CAR_CODE_W-1:0] car_codes_s7;
  reg car_track_s7;
  reg [CAR_SYM_W-1:0] car_sym_s7;
  reg [CAR_COUNT_W-1:0] car_count_s7;
  reg [CAR_COUNT_W-1:0] car_rel_s7;
  reg car_run_s7;
  reg car_step_s7;
  reg [CAR_KIND_W-1:0] car_kind_s7;
  reg car_preload_s7;
  reg [CAR_PHASE_W-1:0] car_preload_freq_s7;
  reg car_incoh_s7;
  reg car_check_s7;
  reg car_lock_s7;
  reg car_seen_s7;
  reg [CAR_NOTE_W-1:0] car_note_s7;
  reg car_agree_s7;
  reg car_reject_s7;
  reg [CAR_MISS_W-1:0] car_miss_s7;
  reg car_word_s7;
  reg [4:0] car_fill_s7;
  reg car_sync_en_s7;
  reg [CAR_COPY_W-1:0] car_copy_s7;
  reg signed [CAR_AGREE_W-1:0] car_droop_s7;
  reg [CAR_FINE_W-1:0] car_fine_s7;
  reg [CAR_PHASE_W-1:0] car_fref_s7;
  reg car_valid_s7;
  reg [CAR_LONG_W-1:0] car_long_c_s7;
  reg [CAR_LONG_W-1:0] car_long_s_s7;
  reg car_coh_s7;
  reg [CAR_LOW_W-1:0] car_low_s7;
  reg [CAR_SHORT_W-1:0] car_short_c_s7;
  reg [CAR_SHORT_W-1:0] car_short_s_s7;
  reg [CAR_OCT_W-1:0] car_oct_s7;
  reg car_oct_valid_s7;
  reg [CAR_TURN_W-1:0] car_turn_pos_s7;
  reg [CAR_RUN_W-1:0] car_run_cnt_s7;
  reg car_run_sign_s7;
  reg [CAR_SINCE_W-1:0] car_since_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      car_vld_s7 <= 1'b0;
    end else begin
      car_vld_s7 <= car_vld_s6;
    end
  end

  always @(posedge clk) begin
    car_hdr_s7 <= car_hdr_s6;
    car_mod_s7 <= car_mod_s6;
    car_gear_s7 <= car_loop_s6[CAR_LOOP_GEAR_LSB+:8];
    car_phase_next_s7 <= car_phase_next_s6;
    car_freq_s7 <= car_freq_s6;
    car_fbt_c_s7 <= car_fbt_c_s6;
    car_fbt_s_s7 <= car_fbt_s_s6;
    car_fbt_cps_s7 <= car_fb_kcps_s6[CAR_FB_KSHIFT+CAR_FB_TERM_W-1:CAR_FB_KSHIFT];
    car_fbt_smc_s7 <= car_fb_ksmc_s6[CAR_FB_KSHIFT+CAR_FB_TERM_W-1:CAR_FB_KSHIFT];
    car_xi_s7 <= car_xi_s6;
    car_xq_s7 <= car_xq_s6;
    car_yi_s7 <= car_yi_s6;
    car_yq_s7 <= car_yq_s6;
    car_code_s7 <= car_code_s6;
    car_codes_s7 <= car_loop_s6[2*CAR_CODE_W-1:0];
    car_track_s7 <= car_track_s6;
    car_sym_s7 <= car_sym_s6;
    car_count_s7 <= car_count_s6;
    car_rel_s7 <= car_rel_s6;
    car_run_s7 <= car_run_s6;
    car_step_s7 <= car_step_s6;
    car_kind_s7 <= car_kind_s6;
    car_preload_s7 <= car_preload_s6;
    car_preload_freq_s7 <= car_resid_neg_s6;
    car_incoh_s7 <= car_st_s6[CAR_ST_INCOH];
    car_check_s7 <= car_check_s6;
    car_lock_s7 <= car_st_s6[CAR_ST_LOCK];
    car_seen_s7 <= car_st_s6[CAR_ST_SEEN];
    car_agree_s7 <= car_st_s6[CAR_ST_AGREE];
    car_reject_s7 <= car_st_s6[CAR_ST_REJECT];
    car_miss_s7 <= car_st_s6[CAR_ST_MISS_LSB+:CAR_MISS_W];
    car_word_s7 <= car_st_s6[CAR_ST_WORD];
    car_fill_s7 <= car_fill_s6;
    car_sync_en_s7 <= car_sync_en_s6;
    car_copy_s7 <= car_copy_step_s6;
    car_droop_s7 <= car_droop_prod_s6[CAR_DROOP_SHIFT+:CAR_AGREE_W];
    car_fine_s7 <= car_recheck_start_s6 ? {CAR_FINE_W{1'b0}} : car_fine_s6;
    car_fref_s7 <= car_st_s6[CAR_ST_FREF_LSB+:CAR_PHASE_W];
    car_valid_s7 <= car_st_s6[CAR_ST_VALID];
    car_long_c_s7 <= car_st_s6[CAR_ST_LONG_C_LSB+:CAR_LONG_W];
    car_long_s_s7 <= car_st_s6[CAR_ST_LONG_S_LSB+:CAR_LONG_W];
    car_coh_s7 <= car_st_s6[CAR_ST_COH];
    car_low_s7 <= car_st_s6[CAR_ST_LOW_LSB+:CAR_LOW_W];
    car_short_c_s7 <= car_sy_s6[CAR_SY_SHORT_C_LSB+:CAR_SHORT_W];
    car_short_s_s7 <= car_sy_s6[CAR_SY_SHORT_S_LSB+:CAR_SHORT_W];
    car_oct_s7 <= car_sy_s6[CAR_SY_OCT_LSB+:CAR_OCT_W];
    car_oct_valid_s7 <= car_sy_s6[CAR_SY_OCT_VALID];
    car_turn_pos_s7 <= car_sy_s6[CAR_SY_TURN_LSB+:CAR_TURN_W];
    car_run_cnt_s7 <= car_sy_s6[CAR_SY_RUN_LSB+:CAR_RUN_W];
    car_run_sign_s7 <= car_sy_s6[CAR_SY_RUN_SIGN];
    car_since_s7 <= car_sy_s6[CAR_SY_SINCE_LSB+:CAR_SINCE_W];
    car_note_s7 <= car_sy_s6[CAR_SY_NOTE_LSB+:CAR_NOTE_W];
  end

  // correlator history, kept in the history context of the estimator
  wire [CAR_SYNC_HIST_W-1:0] car_hist_read_s7;
  assign car_hist_s7 = car_hdr_s7[MCD_HDR_FLUSH] ? {CAR_SYNC_HIST_W{1'b0}} : car_hist_read_s7;
  wire [CAR_SYNC_HIST_W-1:0] car_hist_next_s7 = {car_hist_s7[CAR_SYNC_HIST_W-4:0], car_index_s7};

  // estimator pipeline of every item
  mcd_car_est #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_estimator (
      .clk(clk),
      .rst_n(rst_n),
      .eq_vld(eq_vld),
      .eq_hdr(eq_hdr),
      .eq_mf_i(eq_mf_i),
      .eq_mf_q(eq_mf_q),
      .est_mod_s1(car_mod_s1),
      .est_gain_s1(car_gain_s1),
      .est_count_s7(car_count_s7),
      .est_run_s7(car_run_s7),
      .est_track_s7(car_track_s7),
      .est_sync_hist_new_s7(car_hist_next_s7),
      .est_sync_hist_s7(car_hist_read_s7),
      .est_ang_re_s6(car_vld_s6 & (car_step_s6 | car_check_s6)),
      .est_ang_raddr_s6({!car_check_s6 && car_kind_s6[0], car_hdr_s6[MCD_HDR_CH_LSB+:AW]}),
      .est_ang_rdata_s7(car_angle_s7)
  );

  // decision index
  reg [2:0] car_index_r_s7;

  always @(*) begin
    case (car_mod_s7)
      MCD_MOD_BPSK: car_index_r_s7 = car_pos_i_s7 ? 3'd0 : 3'd1;
      MCD_MOD_QPSK: car_index_r_s7 = {1'b0, ~car_pos_q_s7, car_pos_i_s7 ^ car_pos_q_s7};
      default: begin
        case (car_dec_s7)
          CAR_DEC_AXIS_I: car_index_r_s7 = car_pos_i_s7 ? 3'd0 : 3'd4;
          CAR_DEC_AXIS_Q: car_index_r_s7 = car_pos_q_s7 ? 3'd2 : 3'd6;
          default: car_index_r_s7 = {~car_pos_q_s7, car_pos_i_s7 ^ car_pos_q_s7, 1'b1};
        endcase
      end
    endcase
  end

  assign car_index_s7 = car_index_r_s7;

  // rotation of a find in eighths of a cycle
  reg [CAR_INDEX_W-1:0] car_rot_top_s7;

  always @(*) begin
    case (car_mod_s7)
      MCD_MOD_BPSK: car_rot_top_s7 = {car_rot_s7[0], 2'd0};
      MCD_MOD_QPSK: car_rot_top_s7 = {car_rot_s7[1:0], 1'd0};
      default: car_rot_top_s7 = car_rot_s7;
    endcase
  end

  // The carrier lock is set in cycle 9, but the rising symbol decides whether a
  // find turns this cycle's phase write, so the lock unit forms it in cycle 7.

  // loop update, held at zero until the loop runs
  wire [CAR_PHASE_W-1:0] car_e_phase_s7 = {
    {(CAR_PHASE_W - CAR_ERR_W) {car_e_s7[CAR_ERR_W-1]}}, car_e_s7
  };
  wire [CAR_FREQ_W-1:0] car_e_freq_s7 = {
    {(CAR_FREQ_W - CAR_ERR_W) {car_e_s7[CAR_ERR_W-1]}}, car_e_s7
  };
  wire [4:0] car_kp_shift_s7 = CAR_KP_BASE[4:0] - {1'b0, car_code_s7};
  wire [4:0] car_ki_shift_s7 = CAR_KI_BASE[4:0] - {car_code_s7, 1'b0};
  wire [CAR_PHASE_W-1:0] car_phase_loop_s7 = car_phase_next_s7 - (car_e_phase_s7 << car_kp_shift_s7);

  // the turn J only reaches the top three bits, which take the late select last
  wire [CAR_INDEX_W-1:0] car_phase_top_s7 = car_phase_loop_s7[CAR_PHASE_W-1:CAR_ROT_LSB];
  wire [CAR_INDEX_W-1:0] car_phase_turned_s7 = car_phase_top_s7 - car_rot_top_s7;
  wire [CAR_PHASE_W-1:0] car_phase_new_s7 = {
    car_sync_turn_s7 ? car_phase_turned_s7 : car_phase_top_s7, car_phase_loop_s7[CAR_ROT_LSB-1:0]
  };
  wire [CAR_FREQ_W-1:0] car_freq_new_s7 = car_freq_s7 - (car_e_freq_s7 << car_ki_shift_s7);
  wire [CAR_PHASE_W-1:0] car_phase_w_s7 = car_run_s7 ? car_phase_new_s7 : {CAR_PHASE_W{1'b0}};
  reg [CAR_FREQ_W-1:0] car_freq_w_s7;

  always @(*) begin
    if (car_preload_s7) begin
      car_freq_w_s7 = {car_preload_freq_s7, {CAR_FREQ_FRAC{1'b0}}};
    end else if (car_run_s7) begin
      car_freq_w_s7 = car_freq_new_s7;
    end else begin
      car_freq_w_s7 = {CAR_FREQ_W{1'b0}};
    end
  end

  assign car_loop_we_s7 = car_vld_s7;
  assign car_loop_waddr_s7 = car_hdr_s7[MCD_HDR_CH_LSB+:AW];
  assign car_loop_wdata_s7 = {car_sym_s7 + 1'b1, car_freq_w_s7, car_phase_w_s7};

  // estimate refinement, A then P1 to P16 with shifts 4 down to 0
  wire [1:0] car_m_s7 = (car_mod_s7 == MCD_MOD_BPSK) ? 2'd1 : (car_mod_s7 == MCD_MOD_QPSK) ? 2'd2 :
      2'd3;
  wire [4:0] car_step_shift_s7 = {2'd0, CAR_ANG_P16 - car_kind_s7};

  wire signed [CAR_FINE_W-1:0] car_angle_ext_s7 = {
    {(CAR_FINE_W - CAR_ANGLE_W) {car_angle_s7[CAR_ANGLE_W-1]}}, car_angle_s7
  };
  wire signed [CAR_FINE_W-1:0] car_fine_cur_s7 = car_fine_s7;
  wire signed [CAR_FINE_W-1:0] car_pick_s7 = ((car_fine_cur_s7 >>> car_step_shift_s7) -
      car_angle_ext_s7 + 22'sd2048) >>> 12;
  wire [CAR_FINE_W-1:0] car_cand_s7 = car_angle_ext_s7 + (car_pick_s7 <<< 12);
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [CAR_AGREE_W-1:0] car_droop_fine_s7 = car_droop_s7 >>> (5'd16 - {3'd0, car_m_s7});
  /* verilator lint_on UNUSEDSIGNAL */
  // bpsk starts from zero, because its lag-one angle turns against the offset
  wire [CAR_FINE_W-1:0] car_start_s7 = (car_m_s7 == 2'd1) ? {CAR_FINE_W{1'b0}} :
      (car_angle_ext_s7 <<< ({2'd0, car_m_s7} + 4'd6));
  wire [CAR_FINE_W-1:0] car_fine_new_s7 = (car_kind_s7 == CAR_ANG_A) ?
      (car_start_s7 - car_droop_fine_s7[CAR_FINE_W-1:0]) : (car_cand_s7 << car_step_shift_s7);

  // coarse word of an estimate into the copy at count E + 17
  wire [CAR_COPY_W-1:0] car_est_word_s7;

  mcd_car_word u_copy_word (
      .word_fine(car_fine_s7),
      .word_m(car_m_s7),
      .word_coarse(car_est_word_s7)
  );

  wire car_copy_add_s7 = !car_run_s7 && (car_rel_s7 == CAR_COPY_OFFSET[CAR_COUNT_W-1:0]);
  wire [CAR_COPY_W-1:0] car_copy_new_s7 = car_copy_s7 +
      (car_copy_add_s7 ? car_est_word_s7 : {CAR_COPY_W{1'b0}});

  // agreement of the droop-corrected lag-one estimate with the integrator alone
  wire signed [33:0] car_freq_hi_s7 = {
    {2{car_freq_s7[CAR_FREQ_W-1]}}, car_freq_s7[CAR_FREQ_W-1:CAR_FREQ_FRAC]
  };
  wire signed [33:0] car_agree_sum_s7 = car_freq_hi_s7 + $signed(
      {car_angle_s7, 22'd0}
  ) - car_droop_s7;

  // correlator fill and flags
  wire car_sync_on_s7 = car_run_s7 && car_sync_en_s7;
  wire [4:0] car_fill_new_s7 = (!car_sync_on_s7 || car_find_s7) ? 5'd0 :
      (car_fill_s7 == 5'd31) ? 5'd31 : car_fill_s7 + 5'd1;
  // a period trusted before the rising symbol of the carrier lock is forgotten there
  wire car_word_before_s7 = car_word_s7 && !car_rise_s7;
  wire car_word_new_s7 = car_word_before_s7 || car_hit_s7;

  // stages 8 and 9, lock, slip and status update
  mcd_car_lock #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_lock (
      .clk(clk),
      .rst_n(rst_n),
      .car_agree_s7(car_agree_s7),
      .car_dec_s7(car_dec_s7),
      .car_e_s7(car_e_s7),
      .car_rad_s7(car_rad_s7),
      .car_fbt_c_s7(car_fbt_c_s7),
      .car_fbt_cps_s7(car_fbt_cps_s7),
      .car_fbt_s_s7(car_fbt_s_s7),
      .car_fbt_smc_s7(car_fbt_smc_s7),
      .car_pos_i_s7(car_pos_i_s7),
      .car_pos_q_s7(car_pos_q_s7),
      .car_agree_sum_s7(car_agree_sum_s7),
      .car_check_s7(car_check_s7),
      .car_code_s7(car_code_s7),
      .car_coh_s7(car_coh_s7),
      .car_copy_s7(car_copy_s7),
      .car_copy_new_s7(car_copy_new_s7),
      .car_count_s7(car_count_s7),
      .car_fill_new_s7(car_fill_new_s7),
      .car_fine_new_s7(car_fine_new_s7),
      .car_fine_s7(car_fine_s7),
      .car_word_before_s7(car_word_before_s7),
      .car_word_new_s7(car_word_new_s7),
      .car_fref_s7(car_fref_s7),
      .car_freq_hi_s7(car_freq_hi_s7),
      .car_freq_new_s7(car_freq_w_s7[CAR_FREQ_W-1:CAR_FREQ_FRAC]),
      .car_gear_s7(car_gear_s7),
      .car_hdr_s7(car_hdr_s7),
      .car_lock_s7(car_lock_s7),
      .car_long_c_s7(car_long_c_s7),
      .car_long_s_s7(car_long_s_s7),
      .car_codes_s7(car_codes_s7),
      .car_low_s7(car_low_s7),
      .car_m_s7(car_m_s7),
      .car_miss_s7(car_miss_s7),
      .car_mod_s7(car_mod_s7),
      .car_oct_s7(car_oct_s7),
      .car_oct_valid_s7(car_oct_valid_s7),
      .car_prev_vld_new_s7(car_prev_vld_new_s7),
      .car_prev_rot_new_s7(car_prev_rot_new_s7),
      .car_rcnt_s9(car_rcnt_s9),
      .car_rise_s7(car_rise_s7),
      .car_rel_s7(car_rel_s7),
      .car_reject_s7(car_reject_s7),
      .car_preload_s7(car_preload_s7),
      .car_incoh_s7(car_incoh_s7),
      .car_run_s7(car_run_s7),
      .car_run_cnt_s7(car_run_cnt_s7),
      .car_run_sign_s7(car_run_sign_s7),
      .car_seen_s7(car_seen_s7),
      .car_note_s7(car_note_s7),
      .car_sync_hit_s7(car_hit_s7),
      .car_sync_rot_s7(car_rot_s7),
      .car_sync_turn_s7(car_sync_turn_s7),
      .car_short_c_s7(car_short_c_s7),
      .car_short_s_s7(car_short_s_s7),
      .car_since_s7(car_since_s7),
      .car_step_s7(car_step_s7),
      .car_sym_s7(car_sym_s7),
      .car_sync_en_s7(car_sync_en_s7),
      .car_sync_slip_s7(car_sync_slip_s7),
      .car_track_s7(car_track_s7),
      .car_turn_pos_s7(car_turn_pos_s7),
      .car_valid_s7(car_valid_s7),
      .car_vld_s7(car_vld_s7),
      .car_xi_s7(car_xi_s7),
      .car_xq_s7(car_xq_s7),
      .car_yi_s7(car_yi_s7),
      .car_yq_s7(car_yq_s7),
      .car_keep_s9(car_keep_s9),
      .car_est_ch(car_est_ch),
      .car_est_freq(car_est_freq),
      .car_est_acq(car_est_acq),
      .car_est_rcnt(car_est_rcnt),
      .car_est_sym(car_est_sym),
      .car_est_vld(car_est_vld),
      .car_fb_ch(car_fb_ch),
      .car_fb_err_i(car_fb_err_i),
      .car_fb_err_q(car_fb_err_q),
      .car_fb_rcnt(car_fb_rcnt),
      .car_fb_sym(car_fb_sym),
      .car_fb_track(car_fb_track),
      .car_fb_vld(car_fb_vld),
      .car_hdr(car_hdr),
      .car_i(car_i),
      .car_lock(car_lock),
      .car_carlock(car_carlock),
      .car_q(car_q),
      .car_slip(car_slip),
      .car_st_waddr_s9(car_st_waddr_s9),
      .car_st_wdata_s9(car_st_wdata_s9),
      .car_st_we_s9(car_st_we_s9),
      .car_sy_wdata_s9(car_sy_wdata_s9),
      .car_track(car_track),
      .car_vld(car_vld)
  );

endmodule
