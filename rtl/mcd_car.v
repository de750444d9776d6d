module mcd_car #(
    parameter integer NUM_CHANNELS = 8
) (
    input wire clk,
    input wire rst_n,

    // lane input
    input wire        eq_vld,
    input wire [12:0] eq_hdr,
    input wire [17:0] eq_i,
    input wire [17:0] eq_q,
    input wire [17:0] eq_mf_i,
    input wire [17:0] eq_mf_q,

    // committed configuration
    input wire [NUM_CHANNELS*2-1:0] ctl_mod,
    input wire [NUM_CHANNELS*32-1:0] ctl_loop,
    input wire [NUM_CHANNELS*32-1:0] ctl_sync,
    input wire [NUM_CHANNELS-1:0] ctl_sync_en,
    input wire [NUM_CHANNELS*32-1:0] ctl_car_fstep,
    input wire [NUM_CHANNELS*8-1:0] ctl_car_gdelay,

    // symbol output
    output reg         car_vld,
    output reg  [12:0] car_hdr,
    output reg  [17:0] car_i,
    output reg  [17:0] car_q,
    output reg         car_lock,
    output reg         car_track,
    output wire        car_slip,

    // feedback to the equalizer
    output reg        car_fb_vld,
    output reg [ 4:0] car_fb_ch,
    output reg [ 7:0] car_fb_sym,
    output reg [17:0] car_fb_err_i,
    output reg [17:0] car_fb_err_q,
    output reg        car_fb_track,
    output wire [ 3:0] car_fb_epoch,
    output wire [ 1:0] car_fb_rcnt,

    // coarse frequency estimate to the matched filter
    output wire        car_est_vld,
    output wire [ 4:0] car_est_ch,
    output wire [ 3:0] car_est_epoch,
    output wire [ 1:0] car_est_rcnt,
    output wire [ 7:0] car_est_sym,
    output wire [31:0] car_est_freq
);

  `include "mcd_defs.vh"
  `include "mcd_regs.vh"
  `include "mcd_car_defs.vh"

  localparam integer N = NUM_CHANNELS;
  localparam integer AW = (N > 1) ? $clog2(N) : 1;
  localparam integer LOOP_ACT_W = 16;
  localparam integer LOOP_GEAR_LSB = 8;

  function [MCD_SW-1:0] sat_sample;
    input signed [MCD_SW+1:0] value;
    begin
      if (value > $signed({3'b000, {(MCD_SW - 1) {1'b1}}})) begin
        sat_sample = {1'b0, {(MCD_SW - 1) {1'b1}}};
      end else if (value < $signed({3'b111, {(MCD_SW - 1) {1'b0}}})) begin
        sat_sample = {1'b1, {(MCD_SW - 1) {1'b0}}};
      end else begin
        sat_sample = value[MCD_SW-1:0];
      end
    end
  endfunction

  // input item
  wire [MCD_CH_W-1:0] car_ch_s0 = eq_hdr[MCD_HDR_CH_LSB+:MCD_CH_W];
  wire [AW-1:0] car_idx_s0 = car_ch_s0[AW-1:0];
  wire [MCD_EPOCH_W-1:0] car_epoch_s0 = eq_hdr[MCD_HDR_EPOCH_LSB+:MCD_EPOCH_W];
  wire car_tok_s0 = eq_vld & eq_hdr[MCD_HDR_TOK];
  wire car_ontime_s0 = eq_vld & eq_hdr[MCD_HDR_ONTIME];

  // per-channel active set, epoch and pending flags
  reg [N*MCD_MOD_W-1:0] car_act_mod_q;
  reg [N*LOOP_ACT_W-1:0] car_act_loop_q;
  reg [N*CAR_STEP_W-1:0] car_act_fstep_q;
  reg [N*CAR_GDELAY_W-1:0] car_act_gdelay_q;
  // the active epoch is read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  reg [N*MCD_EPOCH_W-1:0] car_act_epoch_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [N-1:0] car_pend_tok_q;
  reg [N-1:0] car_pend_flush_q;
  reg [N-1:0] car_pend_restart_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      car_act_mod_q <= {N * MCD_MOD_W{1'b0}};
      car_act_loop_q <= {N * LOOP_ACT_W{1'b0}};
      car_act_fstep_q <= {N * CAR_STEP_W{1'b0}};
      car_act_gdelay_q <= {N * CAR_GDELAY_W{1'b0}};
      car_act_epoch_q <= {N * MCD_EPOCH_W{1'b0}};
    end else if (car_tok_s0) begin
      car_act_mod_q[car_idx_s0*MCD_MOD_W+:MCD_MOD_W] <= ctl_mod[car_idx_s0*MCD_MOD_W+:MCD_MOD_W];
      car_act_loop_q[car_idx_s0*LOOP_ACT_W+:LOOP_ACT_W] <= {
        ctl_loop[car_idx_s0*32+MCD_LOOP_GEAR_LSB+:8], ctl_loop[car_idx_s0*32+:8]
      };
      car_act_fstep_q[car_idx_s0*CAR_STEP_W+:CAR_STEP_W] <= ctl_car_fstep[car_idx_s0*32+:32];
      car_act_gdelay_q[car_idx_s0*CAR_GDELAY_W+:CAR_GDELAY_W] <= ctl_car_gdelay[car_idx_s0*8+:8];
      car_act_epoch_q[car_idx_s0*MCD_EPOCH_W+:MCD_EPOCH_W] <= car_epoch_s0;
    end
  end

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

  wire [MCD_MOD_W-1:0] car_mod_s0 = eq_hdr[MCD_HDR_TOK] ?
      ctl_mod[car_idx_s0*MCD_MOD_W+:MCD_MOD_W] : car_act_mod_q[car_idx_s0*MCD_MOD_W+:MCD_MOD_W];
  wire [LOOP_ACT_W-1:0] car_loop_s0 = eq_hdr[MCD_HDR_TOK] ? {
    ctl_loop[car_idx_s0*32+MCD_LOOP_GEAR_LSB+:8], ctl_loop[car_idx_s0*32+:8]
  } : car_act_loop_q[car_idx_s0*LOOP_ACT_W+:LOOP_ACT_W];
  wire [CAR_STEP_W-1:0] car_fstep_s0 = eq_hdr[MCD_HDR_TOK] ?
      ctl_car_fstep[car_idx_s0*32+:32] : car_act_fstep_q[car_idx_s0*CAR_STEP_W+:CAR_STEP_W];
  wire [CAR_GDELAY_W-1:0] car_gdelay_s0 = eq_hdr[MCD_HDR_TOK] ?
      ctl_car_gdelay[car_idx_s0*8+:8] : car_act_gdelay_q[car_idx_s0*CAR_GDELAY_W+:CAR_GDELAY_W];

  wire signed [MCD_SW:0] car_xsum_s0 = $signed(
      {eq_i[MCD_SW-1], eq_i}
  ) + $signed(
      {eq_q[MCD_SW-1], eq_q}
  );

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

  // stage 1
  reg car_vld_s1;
  reg [MCD_HDR_W-1:0] car_hdr_s1;
  reg [MCD_SW-1:0] car_xi_s1;
  reg [MCD_SW-1:0] car_xq_s1;
  reg signed [MCD_SW:0] car_xsum_s1;
  reg [MCD_MOD_W-1:0] car_mod_s1;
  reg [LOOP_ACT_W-1:0] car_loop_s1;
  reg [CAR_STEP_W-1:0] car_fstep_s1;
  reg [CAR_GDELAY_W-1:0] car_gdelay_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      car_vld_s1 <= 1'b0;
    end else begin
      car_vld_s1 <= car_ontime_s0;
    end
  end

  always @(posedge clk) begin
    car_hdr_s1 <= car_hdr_s0;
    car_xi_s1 <= eq_i;
    car_xq_s1 <= eq_q;
    car_xsum_s1 <= car_xsum_s0;
    car_mod_s1 <= car_mod_s0;
    car_loop_s1 <= car_loop_s0;
    car_fstep_s1 <= car_fstep_s0;
    car_gdelay_s1 <= car_gdelay_s0;
  end

  wire car_flush_s1 = car_hdr_s1[MCD_HDR_FLUSH];
  wire [CAR_PHASE_W-1:0] car_phase_s1 = car_flush_s1 ? {CAR_PHASE_W{1'b0}} :
      car_loop_rdata_s1[CAR_PHASE_W-1:0];
  wire [CAR_FREQ_W-1:0] car_freq_s1 = car_flush_s1 ? {CAR_FREQ_W{1'b0}} :
      car_loop_rdata_s1[CAR_LOOP_CTX_W-1:CAR_PHASE_W];

  // sine lookup at i and 255 - i
  wire [CAR_TAB_ADDR_W-1:0] car_tab_addr_s1 = car_phase_s1[CAR_PHASE_W-3-:CAR_TAB_ADDR_W];
  wire [CAR_TAB_W-1:0] car_tab_sin_s1;
  wire [CAR_TAB_W-1:0] car_tab_cos_s1;

  mcd_car_sin_rom u_sin_rom (
      .addr(car_tab_addr_s1),
      .data(car_tab_sin_s1)
  );

  mcd_car_sin_rom u_cos_rom (
      .addr(~car_tab_addr_s1),
      .data(car_tab_cos_s1)
  );

  // stage 2
  reg car_vld_s2;
  reg [MCD_HDR_W-1:0] car_hdr_s2;
  reg [MCD_SW-1:0] car_xi_s2;
  reg [MCD_SW-1:0] car_xq_s2;
  reg signed [MCD_SW:0] car_xsum_s2;
  reg [MCD_MOD_W-1:0] car_mod_s2;
  reg [LOOP_ACT_W-1:0] car_loop_s2;
  reg [CAR_STEP_W-1:0] car_fstep_s2;
  reg [CAR_GDELAY_W-1:0] car_gdelay_s2;
  reg [CAR_TAB_W-1:0] car_tab_sin_s2;
  reg [CAR_TAB_W-1:0] car_tab_cos_s2;
  reg [1:0] car_quad_s2;
  reg [CAR_PHASE_W-1:0] car_phase_next_s2;
  reg [CAR_FREQ_W-1:0] car_freq_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      car_vld_s2 <= 1'b0;
    end else begin
      car_vld_s2 <= car_vld_s1;
    end
  end

  always @(posedge clk) begin
    car_hdr_s2 <= car_hdr_s1;
    car_xi_s2 <= car_xi_s1;
    car_xq_s2 <= car_xq_s1;
    car_xsum_s2 <= car_xsum_s1;
    car_mod_s2 <= car_mod_s1;
    car_loop_s2 <= car_loop_s1;
    car_fstep_s2 <= car_fstep_s1;
    car_gdelay_s2 <= car_gdelay_s1;
    car_tab_sin_s2 <= car_tab_sin_s1;
    car_tab_cos_s2 <= car_tab_cos_s1;
    car_quad_s2 <= car_phase_s1[CAR_PHASE_W-1-:2];
    car_phase_next_s2 <= car_phase_s1 + car_freq_s1[CAR_FREQ_W-1:CAR_FREQ_FRAC];
    car_freq_s2 <= car_freq_s1;
  end

  // quadrant signs
  wire signed [CAR_COEF_W-1:0] car_tab_sin_ext_s2 = $signed({2'b00, car_tab_sin_s2});
  wire signed [CAR_COEF_W-1:0] car_tab_cos_ext_s2 = $signed({2'b00, car_tab_cos_s2});
  reg signed  [CAR_COEF_W-1:0] car_sin_s2;
  reg signed  [CAR_COEF_W-1:0] car_cos_s2;

  always @(*) begin
    case (car_quad_s2)
      2'd0: begin
        car_sin_s2 = car_tab_sin_ext_s2;
        car_cos_s2 = car_tab_cos_ext_s2;
      end
      2'd1: begin
        car_sin_s2 = car_tab_cos_ext_s2;
        car_cos_s2 = -car_tab_sin_ext_s2;
      end
      2'd2: begin
        car_sin_s2 = -car_tab_sin_ext_s2;
        car_cos_s2 = -car_tab_cos_ext_s2;
      end
      default: begin
        car_sin_s2 = -car_tab_cos_ext_s2;
        car_cos_s2 = car_tab_sin_ext_s2;
      end
    endcase
  end

  // stage 3
  reg car_vld_s3;
  reg [MCD_HDR_W-1:0] car_hdr_s3;
  reg signed [MCD_SW-1:0] car_xi_s3;
  reg signed [MCD_SW-1:0] car_xq_s3;
  reg signed [MCD_SW:0] car_xsum_s3;
  reg [MCD_MOD_W-1:0] car_mod_s3;
  reg [LOOP_ACT_W-1:0] car_loop_s3;
  reg [CAR_STEP_W-1:0] car_fstep_s3;
  reg [CAR_GDELAY_W-1:0] car_gdelay_s3;
  reg [CAR_PHASE_W-1:0] car_phase_next_s3;
  reg [CAR_FREQ_W-1:0] car_freq_s3;
  reg signed [CAR_COEF_W-1:0] car_cos_s3;
  reg signed [CAR_COEF_W-1:0] car_smc_s3;
  reg signed [CAR_COEF_W-1:0] car_cps_s3;
  reg signed [CAR_COEF_W-1:0] car_sin_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      car_vld_s3 <= 1'b0;
    end else begin
      car_vld_s3 <= car_vld_s2;
    end
  end

  always @(posedge clk) begin
    car_hdr_s3 <= car_hdr_s2;
    car_xi_s3 <= car_xi_s2;
    car_xq_s3 <= car_xq_s2;
    car_xsum_s3 <= car_xsum_s2;
    car_mod_s3 <= car_mod_s2;
    car_loop_s3 <= car_loop_s2;
    car_fstep_s3 <= car_fstep_s2;
    car_gdelay_s3 <= car_gdelay_s2;
    car_phase_next_s3 <= car_phase_next_s2;
    car_freq_s3 <= car_freq_s2;
    car_cos_s3 <= car_cos_s2;
    car_smc_s3 <= car_sin_s2 - car_cos_s2;
    car_cps_s3 <= car_cos_s2 + car_sin_s2;
    car_sin_s3 <= car_sin_s2;
  end

  // stages 4 and 5, derotator
  wire [MCD_SW-1:0] car_yi_s5;
  wire [MCD_SW-1:0] car_yq_s5;

  mcd_car_rot #(
      .IN_W(MCD_SW)
  ) u_derotator (
      .clk(clk),
      .rot_sum(car_xsum_s3),
      .rot_a(car_xi_s3),
      .rot_b(car_xq_s3),
      .rot_cos(car_cos_s3),
      .rot_smc(car_smc_s3),
      .rot_cps(car_cps_s3),
      .rot_i(car_yi_s5),
      .rot_q(car_yq_s5)
  );

  // feedback terms, the decided point turned back is one of these at the radius.
  // the bits below the feedback lsb and the sign copies above it are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [CAR_COEF_W+CAR_FB_KSHIFT-1:0] car_fb_kcps_s3 = car_cps_s3 * CAR_FB_KDIAG;
  wire signed [CAR_COEF_W+CAR_FB_KSHIFT-1:0] car_fb_ksmc_s3 = car_smc_s3 * CAR_FB_KDIAG;
  wire signed [CAR_COEF_W-1:0] car_fb_sin_s3 = car_sin_s3;
  /* verilator lint_on UNUSEDSIGNAL */

  reg car_vld_s4;
  reg [MCD_HDR_W-1:0] car_hdr_s4;
  reg [MCD_MOD_W-1:0] car_mod_s4;
  reg [LOOP_ACT_W-1:0] car_loop_s4;
  reg [CAR_STEP_W-1:0] car_fstep_s4;
  reg [CAR_GDELAY_W-1:0] car_gdelay_s4;
  reg [CAR_PHASE_W-1:0] car_phase_next_s4;
  reg [CAR_FREQ_W-1:0] car_freq_s4;
  reg signed [CAR_FB_TERM_W-1:0] car_fbt_c_s4;
  reg signed [CAR_FB_TERM_W-1:0] car_fbt_s_s4;
  reg signed [CAR_FB_TERM_W-1:0] car_fbt_cps_s4;
  reg signed [CAR_FB_TERM_W-1:0] car_fbt_smc_s4;
  reg signed [MCD_SW-1:0] car_xi_s4;
  reg signed [MCD_SW-1:0] car_xq_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      car_vld_s4 <= 1'b0;
    end else begin
      car_vld_s4 <= car_vld_s3;
    end
  end

  always @(posedge clk) begin
    car_hdr_s4 <= car_hdr_s3;
    car_mod_s4 <= car_mod_s3;
    car_loop_s4 <= car_loop_s3;
    car_fstep_s4 <= car_fstep_s3;
    car_gdelay_s4 <= car_gdelay_s3;
    car_phase_next_s4 <= car_phase_next_s3;
    car_freq_s4 <= car_freq_s3;
    car_fbt_c_s4 <= car_cos_s3[CAR_COEF_W-1:CAR_FB_RADIUS_SHIFT];
    car_fbt_s_s4 <= car_fb_sin_s3[CAR_COEF_W-1:CAR_FB_RADIUS_SHIFT];
    car_fbt_cps_s4 <= car_fb_kcps_s3[CAR_FB_KSHIFT+CAR_FB_TERM_W-1:CAR_FB_KSHIFT];
    car_fbt_smc_s4 <= car_fb_ksmc_s3[CAR_FB_KSHIFT+CAR_FB_TERM_W-1:CAR_FB_KSHIFT];
    car_xi_s4 <= car_xi_s3;
    car_xq_s4 <= car_xq_s3;
  end

  reg car_vld_s5;
  reg [MCD_HDR_W-1:0] car_hdr_s5;
  reg [MCD_MOD_W-1:0] car_mod_s5;
  reg [LOOP_ACT_W-1:0] car_loop_s5;
  reg [CAR_STEP_W-1:0] car_fstep_s5;
  reg [CAR_GDELAY_W-1:0] car_gdelay_s5;
  reg [CAR_PHASE_W-1:0] car_phase_next_s5;
  reg [CAR_FREQ_W-1:0] car_freq_s5;
  reg signed [CAR_FB_TERM_W-1:0] car_fbt_c_s5;
  reg signed [CAR_FB_TERM_W-1:0] car_fbt_s_s5;
  reg signed [CAR_FB_TERM_W-1:0] car_fbt_cps_s5;
  reg signed [CAR_FB_TERM_W-1:0] car_fbt_smc_s5;
  reg signed [MCD_SW-1:0] car_xi_s5;
  reg signed [MCD_SW-1:0] car_xq_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      car_vld_s5 <= 1'b0;
    end else begin
      car_vld_s5 <= car_vld_s4;
    end
  end

  always @(posedge clk) begin
    car_hdr_s5 <= car_hdr_s4;
    car_mod_s5 <= car_mod_s4;
    car_loop_s5 <= car_loop_s4;
    car_fstep_s5 <= car_fstep_s4;
    car_gdelay_s5 <= car_gdelay_s4;
    car_phase_next_s5 <= car_phase_next_s4;
    car_freq_s5 <= car_freq_s4;
    car_fbt_c_s5 <= car_fbt_c_s4;
    car_fbt_s_s5 <= car_fbt_s_s4;
    car_fbt_cps_s5 <= car_fbt_cps_s4;
    car_fbt_smc_s5 <= car_fbt_smc_s4;
    car_xi_s5 <= car_xi_s4;
    car_xq_s5 <= car_xq_s4;
  end

  // status context
  wire [CAR_ST_CTX_W-1:0] car_st_rdata_s6;
  wire car_st_we_s9;
  wire [AW-1:0] car_st_waddr_s9;
  wire [CAR_ST_CTX_W-1:0] car_st_wdata_s9;

  mcd_ram_1r1w #(
      .DW(CAR_ST_CTX_W),
      .DEPTH(N)
  ) u_status_ram (
      .clk(clk),
      .we(car_st_we_s9),
      .waddr(car_st_waddr_s9),
      .wdata(car_st_wdata_s9),
      .re(car_vld_s5),
      .raddr(car_hdr_s5[MCD_HDR_CH_LSB+:AW]),
      .rdata(car_st_rdata_s6)
  );

  // stages 6 and 7, decision and phase error
  wire car_pos_i_s7;
  wire car_pos_q_s7;
  wire [2:0] car_dec_s7;
  wire [CAR_ERR_W-1:0] car_e_s7;

  mcd_car_pd u_detector (
      .clk(clk),
      .car_yi_s5(car_yi_s5),
      .car_yq_s5(car_yq_s5),
      .car_mod_s5(car_mod_s5),
      .car_pos_i_s7(car_pos_i_s7),
      .car_pos_q_s7(car_pos_q_s7),
      .car_dec_s7(car_dec_s7),
      .car_e_s7(car_e_s7)
  );

  reg car_vld_s6;
  reg [MCD_HDR_W-1:0] car_hdr_s6;
  reg [MCD_MOD_W-1:0] car_mod_s6;
  reg [LOOP_ACT_W-1:0] car_loop_s6;
  reg [CAR_STEP_W-1:0] car_fstep_s6;
  reg [CAR_GDELAY_W-1:0] car_gdelay_s6;
  reg [CAR_PHASE_W-1:0] car_phase_next_s6;
  reg [CAR_FREQ_W-1:0] car_freq_s6;
  reg signed [CAR_FB_TERM_W-1:0] car_fbt_c_s6;
  reg signed [CAR_FB_TERM_W-1:0] car_fbt_s_s6;
  reg signed [CAR_FB_TERM_W-1:0] car_fbt_cps_s6;
  reg signed [CAR_FB_TERM_W-1:0] car_fbt_smc_s6;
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
    car_fstep_s6 <= car_fstep_s5;
    car_gdelay_s6 <= car_gdelay_s5;
    car_phase_next_s6 <= car_phase_next_s5;
    car_freq_s6 <= car_freq_s5;
    car_fbt_c_s6 <= car_fbt_c_s5;
    car_fbt_s_s6 <= car_fbt_s_s5;
    car_fbt_cps_s6 <= car_fbt_cps_s5;
    car_fbt_smc_s6 <= car_fbt_smc_s5;
    car_xi_s6 <= car_xi_s5;
    car_xq_s6 <= car_xq_s5;
    car_yi_s6 <= car_yi_s5;
    car_yq_s6 <= car_yq_s5;
  end

  // status of the channel before this symbol
  wire car_flush_s6 = car_hdr_s6[MCD_HDR_FLUSH];
  wire [CAR_ST_CTX_W-1:0] car_st_s6 = car_flush_s6 ? {CAR_ST_CTX_W{1'b0}} : car_st_rdata_s6;
  wire [CAR_METRIC_W-1:0] car_metric_s6 = car_st_s6[CAR_ST_METRIC_LSB+:CAR_METRIC_W];
  wire car_track_s6 = car_st_s6[CAR_ST_TRACK];
  wire [CAR_SYM_W-1:0] car_sym_s6 = car_st_s6[CAR_ST_SYM_LSB+:CAR_SYM_W];

  // hitless step count
  wire car_arm_s6 = car_hdr_s6[MCD_HDR_TOK] & ~car_hdr_s6[MCD_HDR_FLUSH];
  wire car_armed_s6 = car_arm_s6 | car_st_s6[CAR_ST_ARMED];
  wire [CAR_GDELAY_W-1:0] car_count_s6 = car_arm_s6 ? car_gdelay_s6 :
      car_st_s6[CAR_ST_COUNT_LSB+:CAR_GDELAY_W];
  wire car_step_now_s6 = car_armed_s6 && (car_count_s6 == {CAR_GDELAY_W{1'b0}});
  wire car_armed_next_s6 = car_armed_s6 && (car_count_s6 != {CAR_GDELAY_W{1'b0}});
  wire [CAR_GDELAY_W-1:0] car_count_next_s6 = car_armed_next_s6 ?
      car_count_s6 - 1'b1 : {CAR_GDELAY_W{1'b0}};
  wire [CAR_FREQ_W-1:0] car_step_s6 = car_step_now_s6 ?
      {car_fstep_s6, {CAR_FREQ_FRAC{1'b0}}} : {CAR_FREQ_W{1'b0}};

  wire [3:0] car_code_s6 = car_track_s6 ?
      car_loop_s6[MCD_LOOP_CAR_TRK_LSB+:4] : car_loop_s6[MCD_LOOP_CAR_ACQ_LSB+:4];

  reg car_vld_s7;
  reg [MCD_HDR_W-1:0] car_hdr_s7;
  reg [MCD_MOD_W-1:0] car_mod_s7;
  reg [7:0] car_gear_s7;
  reg [CAR_PHASE_W-1:0] car_phase_next_s7;
  reg [CAR_FREQ_W-1:0] car_freq_step_s7;
  reg signed [CAR_FB_TERM_W-1:0] car_fbt_c_s7;
  reg signed [CAR_FB_TERM_W-1:0] car_fbt_s_s7;
  reg signed [CAR_FB_TERM_W-1:0] car_fbt_cps_s7;
  reg signed [CAR_FB_TERM_W-1:0] car_fbt_smc_s7;
  reg signed [MCD_SW-1:0] car_xi_s7;
  reg signed [MCD_SW-1:0] car_xq_s7;
  reg signed [MCD_SW-1:0] car_yi_s7;
  reg signed [MCD_SW-1:0] car_yq_s7;
  reg [3:0] car_code_s7;
  reg [CAR_METRIC_W-1:0] car_metric_s7;
  reg car_track_s7;
  reg [CAR_SYM_W-1:0] car_sym_s7;
  reg car_armed_s7;
  reg [CAR_GDELAY_W-1:0] car_count_s7;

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
    car_gear_s7 <= car_loop_s6[LOOP_GEAR_LSB+:8];
    car_phase_next_s7 <= car_phase_next_s6;
    car_freq_step_s7 <= car_freq_s6 + car_step_s6;
    car_fbt_c_s7 <= car_fbt_c_s6;
    car_fbt_s_s7 <= car_fbt_s_s6;
    car_fbt_cps_s7 <= car_fbt_cps_s6;
    car_fbt_smc_s7 <= car_fbt_smc_s6;
    car_xi_s7 <= car_xi_s6;
    car_xq_s7 <= car_xq_s6;
    car_yi_s7 <= car_yi_s6;
    car_yq_s7 <= car_yq_s6;
    car_code_s7 <= car_code_s6;
    car_metric_s7 <= car_metric_s6;
    car_track_s7 <= car_track_s6;
    car_sym_s7 <= car_sym_s6;
    car_armed_s7 <= car_armed_next_s6;
    car_count_s7 <= car_count_next_s6;
  end

  // loop update
  wire [CAR_PHASE_W-1:0] car_e_phase_s7 = {
    {(CAR_PHASE_W - CAR_ERR_W) {car_e_s7[CAR_ERR_W-1]}}, car_e_s7
  };
  wire [CAR_FREQ_W-1:0] car_e_freq_s7 = {
    {(CAR_FREQ_W - CAR_ERR_W) {car_e_s7[CAR_ERR_W-1]}}, car_e_s7
  };
  wire [4:0] car_kp_shift_s7 = CAR_KP_BASE[4:0] - {1'b0, car_code_s7};
  wire [4:0] car_ki_shift_s7 = CAR_KI_BASE[4:0] - {car_code_s7, 1'b0};
  wire [CAR_PHASE_W-1:0] car_phase_new_s7 = car_phase_next_s7 - (car_e_phase_s7 << car_kp_shift_s7);
  wire [CAR_FREQ_W-1:0] car_freq_new_s7 = car_freq_step_s7 - (car_e_freq_s7 << car_ki_shift_s7);

  assign car_loop_we_s7 = car_vld_s7;
  assign car_loop_waddr_s7 = car_hdr_s7[MCD_HDR_CH_LSB+:AW];
  assign car_loop_wdata_s7 = {car_freq_new_s7, car_phase_new_s7};

  // decided point turned back into the equalizer frame
  reg signed [CAR_FB_TERM_W-1:0] car_fbp_i_s7;
  reg signed [CAR_FB_TERM_W-1:0] car_fbp_q_s7;

  always @(*) begin
    case (car_dec_s7)
      CAR_DEC_AXIS_I: begin
        car_fbp_i_s7 = car_pos_i_s7 ? car_fbt_c_s7 : -car_fbt_c_s7;
        car_fbp_q_s7 = car_pos_i_s7 ? -car_fbt_s_s7 : car_fbt_s_s7;
      end
      CAR_DEC_AXIS_Q: begin
        car_fbp_i_s7 = car_pos_q_s7 ? car_fbt_s_s7 : -car_fbt_s_s7;
        car_fbp_q_s7 = car_pos_q_s7 ? car_fbt_c_s7 : -car_fbt_c_s7;
      end
      default: begin
        case ({
          car_pos_i_s7, car_pos_q_s7
        })
          2'b11: begin
            car_fbp_i_s7 = car_fbt_cps_s7;
            car_fbp_q_s7 = -car_fbt_smc_s7;
          end
          2'b10: begin
            car_fbp_i_s7 = -car_fbt_smc_s7;
            car_fbp_q_s7 = -car_fbt_cps_s7;
          end
          2'b01: begin
            car_fbp_i_s7 = car_fbt_smc_s7;
            car_fbp_q_s7 = car_fbt_cps_s7;
          end
          default: begin
            car_fbp_i_s7 = -car_fbt_cps_s7;
            car_fbp_q_s7 = car_fbt_smc_s7;
          end
        endcase
      end
    endcase
  end

  // hit test
  wire [CAR_ERR_W-1:0] car_abs_e_s7 = car_e_s7[CAR_ERR_W-1] ? -car_e_s7 : car_e_s7;
  reg  [CAR_ERR_W-1:0] car_hit_limit_s7;

  always @(*) begin
    case (car_mod_s7)
      MCD_MOD_BPSK: car_hit_limit_s7 = CAR_HIT_BPSK[CAR_ERR_W-1:0];
      MCD_MOD_QPSK: car_hit_limit_s7 = CAR_HIT_QPSK[CAR_ERR_W-1:0];
      default: car_hit_limit_s7 = CAR_HIT_8PSK[CAR_ERR_W-1:0];
    endcase
  end

  reg car_vld_s8;
  reg [MCD_HDR_W-1:0] car_hdr_s8;
  reg [7:0] car_gear_s8;
  reg signed [CAR_FB_TERM_W-1:0] car_fbp_i_s8;
  reg signed [CAR_FB_TERM_W-1:0] car_fbp_q_s8;
  reg signed [MCD_SW-1:0] car_xi_s8;
  reg signed [MCD_SW-1:0] car_xq_s8;
  reg signed [MCD_SW-1:0] car_yi_s8;
  reg signed [MCD_SW-1:0] car_yq_s8;
  reg car_hit_s8;
  reg [CAR_METRIC_W-1:0] car_metric_s8;
  reg car_track_s8;
  reg [CAR_SYM_W-1:0] car_sym_s8;
  reg car_armed_s8;
  reg [CAR_GDELAY_W-1:0] car_count_s8;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      car_vld_s8 <= 1'b0;
    end else begin
      car_vld_s8 <= car_vld_s7;
    end
  end

  always @(posedge clk) begin
    car_hdr_s8 <= car_hdr_s7;
    car_gear_s8 <= car_gear_s7;
    car_fbp_i_s8 <= car_fbp_i_s7;
    car_fbp_q_s8 <= car_fbp_q_s7;
    car_xi_s8 <= car_xi_s7;
    car_xq_s8 <= car_xq_s7;
    car_yi_s8 <= car_yi_s7;
    car_yq_s8 <= car_yq_s7;
    car_hit_s8 <= car_abs_e_s7 < car_hit_limit_s7;
    car_metric_s8 <= car_metric_s7;
    car_track_s8 <= car_track_s7;
    car_sym_s8 <= car_sym_s7;
    car_armed_s8 <= car_armed_s7;
    car_count_s8 <= car_count_s7;
  end

  // lock metric
  wire signed [CAR_METRIC_W-1:0] car_metric_signed_s8 = car_metric_s8;
  wire signed [CAR_METRIC_W-1:0] car_metric_leak_s8 = car_metric_signed_s8 >>> CAR_METRIC_LEAK;
  wire signed [CAR_METRIC_W-1:0] car_metric_step_s8 = car_hit_s8 ?
      CAR_METRIC_STEP[CAR_METRIC_W-1:0] : -CAR_METRIC_STEP[CAR_METRIC_W-1:0];
  wire signed [CAR_METRIC_W-1:0] car_metric_new_s8 = car_metric_signed_s8 - car_metric_leak_s8 +
      car_metric_step_s8;

  // tracking error, decided point minus the equalizer output
  wire signed [MCD_SW+1:0] car_fb_full_i_s8 = $signed(
      {{(MCD_SW + 2 - CAR_FB_TERM_W) {car_fbp_i_s8[CAR_FB_TERM_W-1]}}, car_fbp_i_s8}
  ) - $signed(
      {{2{car_xi_s8[MCD_SW-1]}}, car_xi_s8}
  );
  wire signed [MCD_SW+1:0] car_fb_full_q_s8 = $signed(
      {{(MCD_SW + 2 - CAR_FB_TERM_W) {car_fbp_q_s8[CAR_FB_TERM_W-1]}}, car_fbp_q_s8}
  ) - $signed(
      {{2{car_xq_s8[MCD_SW-1]}}, car_xq_s8}
  );
  wire [MCD_SW-1:0] car_fb_sat_i_s8 = sat_sample(car_fb_full_i_s8);
  wire [MCD_SW-1:0] car_fb_sat_q_s8 = sat_sample(car_fb_full_q_s8);

  reg car_vld_s9;
  reg [MCD_HDR_W-1:0] car_hdr_s9;
  reg [7:0] car_gear_s9;
  reg [MCD_SW-1:0] car_fb_err_i_s9;
  reg [MCD_SW-1:0] car_fb_err_q_s9;
  reg signed [MCD_SW-1:0] car_yi_s9;
  reg signed [MCD_SW-1:0] car_yq_s9;
  reg signed [CAR_METRIC_W-1:0] car_metric_s9;
  reg car_track_s9;
  reg [CAR_SYM_W-1:0] car_sym_s9;
  reg car_armed_s9;
  reg [CAR_GDELAY_W-1:0] car_count_s9;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      car_vld_s9 <= 1'b0;
    end else begin
      car_vld_s9 <= car_vld_s8;
    end
  end

  always @(posedge clk) begin
    car_hdr_s9 <= car_hdr_s8;
    car_gear_s9 <= car_gear_s8;
    car_fb_err_i_s9 <= car_fb_sat_i_s8;
    car_fb_err_q_s9 <= car_fb_sat_q_s8;
    car_yi_s9 <= car_yi_s8;
    car_yq_s9 <= car_yq_s8;
    car_metric_s9 <= car_metric_new_s8;
    car_track_s9 <= car_track_s8;
    car_sym_s9 <= car_sym_s8;
    car_armed_s9 <= car_armed_s8;
    car_count_s9 <= car_count_s8;
  end

  // gear shift with hysteresis
  wire signed [CAR_METRIC_W:0] car_gear_enter_s9 = {
    3'b000, car_gear_s9, {CAR_GEAR_ENTER_SHIFT{1'b0}}
  };
  wire signed [CAR_METRIC_W:0] car_gear_leave_s9 = {
    4'b0000, car_gear_s9, {CAR_GEAR_LEAVE_SHIFT{1'b0}}
  };
  wire signed [CAR_METRIC_W:0] car_metric_ext_s9 = {car_metric_s9[CAR_METRIC_W-1], car_metric_s9};
  wire car_track_new_s9 = car_track_s9 ? (car_metric_ext_s9 >= car_gear_leave_s9) :
      (car_metric_ext_s9 >= car_gear_enter_s9);

  assign car_st_we_s9 = car_vld_s9;
  assign car_st_waddr_s9 = car_hdr_s9[MCD_HDR_CH_LSB+:AW];
  assign car_st_wdata_s9 = {
    car_count_s9, car_armed_s9, car_sym_s9 + 1'b1, car_track_new_s9, car_metric_s9
  };

  // symbol output and feedback
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      car_vld <= 1'b0;
      car_fb_vld <= 1'b0;
    end else begin
      car_vld <= car_vld_s9;
      car_fb_vld <= car_vld_s9;
    end
  end

  always @(posedge clk) begin
    car_hdr <= car_hdr_s9;
    car_i <= car_yi_s9;
    car_q <= car_yq_s9;
    car_lock <= car_track_new_s9;
    car_track <= car_track_new_s9;
    car_fb_ch <= car_hdr_s9[MCD_HDR_CH_LSB+:MCD_CH_W];
    car_fb_sym <= car_sym_s9;
    car_fb_err_i <= car_fb_err_i_s9;
    car_fb_err_q <= car_fb_err_q_s9;
    car_fb_track <= car_track_new_s9;
  end

  assign car_slip = 1'b0;
  assign car_fb_epoch = 4'd0;
  assign car_fb_rcnt = 2'd0;
  assign car_est_vld = 1'b0;
  assign car_est_ch = 5'd0;
  assign car_est_epoch = 4'd0;
  assign car_est_rcnt = 2'd0;
  assign car_est_sym = 8'd0;
  assign car_est_freq = 32'd0;

  // estimator inputs and sync word join with the later parts of the lock detector
  wire car_unused = ^{eq_mf_i, eq_mf_q, ctl_sync, ctl_sync_en, car_ch_s0};

endmodule
