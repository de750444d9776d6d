module mcd_car_lock #(
    parameter integer NUM_CHANNELS = 8
) (
    clk,
    rst_n,
    car_agree_s7,
    car_dec_s7,
    car_e_s7,
    car_rad_s7,
    car_fbt_c_s7,
    car_fbt_cps_s7,
    car_fbt_s_s7,
    car_fbt_smc_s7,
    car_pos_i_s7,
    car_pos_q_s7,
    car_agree_sum_s7,
    car_armed_s7,
    car_check_s7,
    car_copy_new_s7,
    car_count_s7,
    car_fill_new_s7,
    car_fine_new_s7,
    car_fine_s7,
    car_found_new_s7,
    car_freq_hi_s7,
    car_freq_w_s7,
    car_gear_s7,
    car_hdr_s7,
    car_hist_next_s7,
    car_lock_s7,
    car_m_s7,
    car_metric_s7,
    car_miss_s7,
    car_mod_s7,
    car_phase_w_s7,
    car_rcnt_s9,
    car_ref_p_s7,
    car_ref_z_s7,
    car_rel_s7,
    car_run_s7,
    car_seen_kept_s7,
    car_settled_s7,
    car_step_s7,
    car_sym_s7,
    car_sync_en_s7,
    car_sync_slip_s7,
    car_track_s7,
    car_turn_s7,
    car_vld_s7,
    car_xi_s7,
    car_xq_s7,
    car_yi_s7,
    car_yq_s7,
    car_est_ch,
    car_est_epoch,
    car_est_freq,
    car_est_rcnt,
    car_est_sym,
    car_est_vld,
    car_fb_ch,
    car_fb_epoch,
    car_fb_err_i,
    car_fb_err_q,
    car_fb_rcnt,
    car_fb_sym,
    car_fb_track,
    car_fb_vld,
    car_hdr,
    car_i,
    car_lock,
    car_q,
    car_slip,
    car_st_waddr_s9,
    car_st_wdata_s9,
    car_st_we_s9,
    car_sy_wdata_s9,
    car_track,
    car_vld
);

  `include "mcd_defs.vh"
  `include "mcd_regs.vh"
  `include "mcd_car_defs.vh"

  input wire clk;
  input wire rst_n;

  // symbol and status after the loop update
  input wire car_agree_s7;
  input wire [CAR_DEC_W-1:0] car_dec_s7;
  input wire [CAR_ERR_W-1:0] car_e_s7;
  input wire [MCD_SW-1:0] car_rad_s7;
  input signed [CAR_FB_TERM_W-1:0] car_fbt_c_s7;
  input signed [CAR_FB_TERM_W-1:0] car_fbt_cps_s7;
  input signed [CAR_FB_TERM_W-1:0] car_fbt_s_s7;
  input signed [CAR_FB_TERM_W-1:0] car_fbt_smc_s7;
  input wire car_pos_i_s7;
  input wire car_pos_q_s7;
  input signed [CAR_AGREE_W-1:0] car_agree_sum_s7;
  input wire [CAR_ARMED_W-1:0] car_armed_s7;
  input wire car_check_s7;
  input wire [CAR_COPY_W-1:0] car_copy_new_s7;
  input wire [CAR_COUNT_W-1:0] car_count_s7;
  input wire [CAR_FILL_W-1:0] car_fill_new_s7;
  input wire [CAR_FINE_W-1:0] car_fine_new_s7;
  input wire [CAR_FINE_W-1:0] car_fine_s7;
  input wire car_found_new_s7;
  input signed [CAR_AGREE_W-1:0] car_freq_hi_s7;
  input wire [CAR_FREQ_W-1:0] car_freq_w_s7;
  input wire [CAR_GEAR_W-1:0] car_gear_s7;
  input wire [MCD_HDR_W-1:0] car_hdr_s7;
  input wire [CAR_SYNC_HIST_W-1:0] car_hist_next_s7;
  input wire car_lock_s7;
  input wire [CAR_ORDER_W-1:0] car_m_s7;
  input wire [CAR_METRIC_W-1:0] car_metric_s7;
  input wire car_miss_s7;
  input wire [MCD_MOD_W-1:0] car_mod_s7;
  input wire [CAR_PHASE_W-1:0] car_phase_w_s7;
  input wire [MCD_RCNT_W-1:0] car_rcnt_s9;
  input wire [CAR_PHASE_W-1:0] car_ref_p_s7;
  input wire [CAR_REF_Z_W-1:0] car_ref_z_s7;
  input wire [CAR_COUNT_W-1:0] car_rel_s7;
  input wire car_run_s7;
  input wire car_seen_kept_s7;
  input wire car_settled_s7;
  input wire car_step_s7;
  input wire [CAR_SYM_W-1:0] car_sym_s7;
  input wire car_sync_en_s7;
  input wire car_sync_slip_s7;
  input wire car_track_s7;
  input wire [CAR_PHASE_W-1:0] car_turn_s7;
  input wire car_vld_s7;
  input signed [MCD_SW-1:0] car_xi_s7;
  input signed [MCD_SW-1:0] car_xq_s7;
  input signed [MCD_SW-1:0] car_yi_s7;
  input signed [MCD_SW-1:0] car_yq_s7;

  // symbol output, feedback, estimate and status write
  output reg [MCD_CH_W-1:0] car_est_ch;
  output reg [MCD_EPOCH_W-1:0] car_est_epoch;
  output reg [MCD_CFREQ_W-1:0] car_est_freq;
  output reg [MCD_RCNT_W-1:0] car_est_rcnt;
  output reg [MCD_FB_SYM_W-1:0] car_est_sym;
  output reg car_est_vld;
  output reg [MCD_CH_W-1:0] car_fb_ch;
  output reg [MCD_EPOCH_W-1:0] car_fb_epoch;
  output reg [MCD_SW-1:0] car_fb_err_i;
  output reg [MCD_SW-1:0] car_fb_err_q;
  output reg [MCD_RCNT_W-1:0] car_fb_rcnt;
  output reg [MCD_FB_SYM_W-1:0] car_fb_sym;
  output reg car_fb_track;
  output reg car_fb_vld;
  output reg [MCD_HDR_W-1:0] car_hdr;
  output reg [MCD_SW-1:0] car_i;
  output reg car_lock;
  output reg [MCD_SW-1:0] car_q;
  output reg car_slip;
  output wire [((NUM_CHANNELS>1)?$clog2(NUM_CHANNELS) : 1)-1:0] car_st_waddr_s9;
  output wire [CAR_ST_CTX_W-1:0] car_st_wdata_s9;
  output wire car_st_we_s9;
  output wire [CAR_SY_CTX_W-1:0] car_sy_wdata_s9;
  output reg car_track;
  output reg car_vld;

  localparam integer N = NUM_CHANNELS;
  localparam integer AW = (N > 1) ? $clog2(N) : 1;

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
  wire [CAR_ERR_W-1:0] car_hit_limit_s7 = car_mod_s7 == MCD_MOD_BPSK ?
      CAR_HIT_BPSK[CAR_ERR_W-1:0] : CAR_HIT_QPSK[CAR_ERR_W-1:0];
  wire car_hit_dist_s7 = car_abs_e_s7 < car_hit_limit_s7;
  wire car_dist_test_s7 = car_mod_s7 == MCD_MOD_BPSK || car_mod_s7 == MCD_MOD_QPSK;

  // 8psk hit on the angle, 256 abs(e) < 51 r
  wire [CAR_HIT_CMP_W-1:0] car_rad_wide_s7 = {{(CAR_HIT_CMP_W - MCD_SW) {1'b0}}, car_rad_s7};
  wire [CAR_HIT_CMP_W-1:0] car_rad51_s7 = ((car_rad_wide_s7 << 5) + (car_rad_wide_s7 << 4)) +
      ((car_rad_wide_s7 << 1) + car_rad_wide_s7);
  wire [CAR_HIT_CMP_W-1:0] car_abs_e_scaled_s7 = {car_abs_e_s7, {CAR_HIT_TAN_SHIFT{1'b0}}};
  wire car_hit_angle_s7 = car_abs_e_scaled_s7 < car_rad51_s7;

  reg car_vld_s8;
  reg [MCD_HDR_W-1:0] car_hdr_s8;
  reg [MCD_MOD_W-1:0] car_mod_s8;
  reg [1:0] car_m_s8;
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
  reg [CAR_COUNT_W-1:0] car_count_s8;
  reg [CAR_COUNT_W-1:0] car_rel_s8;
  reg car_run_s8;
  reg car_check_s8;
  reg car_lock_s8;
  reg [1:0] car_armed_s8;
  reg car_settled_s8;
  reg car_seen_s8;
  reg car_agree_s8;
  reg car_miss_s8;
  reg car_found_s8;
  reg [4:0] car_fill_s8;
  reg car_sync_en_s8;
  reg car_sync_slip_s8;
  reg [CAR_COPY_W-1:0] car_copy_s8;
  reg [CAR_FINE_W-1:0] car_fine_s8;
  reg [CAR_SYNC_HIST_W-1:0] car_hist_s8;
  reg signed [33:0] car_agree_sum_s8;
  reg signed [33:0] car_freq_hi_s8;
  reg [CAR_PHASE_W-1:0] car_ref_p_s8;
  reg [CAR_REF_Z_W-1:0] car_ref_z_s8;
  reg [CAR_PHASE_W-1:0] car_phase_w_s8;
  reg [CAR_FREQ_W-1:0] car_freq_w_s8;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      car_vld_s8 <= 1'b0;
    end else begin
      car_vld_s8 <= car_vld_s7;
    end
  end

  always @(posedge clk) begin
    car_hdr_s8 <= car_hdr_s7;
    car_mod_s8 <= car_mod_s7;
    car_m_s8 <= car_m_s7;
    car_gear_s8 <= car_gear_s7;
    car_fbp_i_s8 <= car_fbp_i_s7;
    car_fbp_q_s8 <= car_fbp_q_s7;
    car_xi_s8 <= car_xi_s7;
    car_xq_s8 <= car_xq_s7;
    car_yi_s8 <= car_yi_s7;
    car_yq_s8 <= car_yq_s7;
    car_hit_s8 <= car_dist_test_s7 ? car_hit_dist_s7 : car_hit_angle_s7;
    car_metric_s8 <= car_metric_s7;
    car_track_s8 <= car_track_s7;
    car_sym_s8 <= car_sym_s7;
    car_count_s8 <= car_count_s7;
    car_rel_s8 <= car_rel_s7;
    car_run_s8 <= car_run_s7;
    car_check_s8 <= car_check_s7;
    car_lock_s8 <= car_lock_s7;
    car_armed_s8 <= car_armed_s7;
    car_settled_s8 <= car_settled_s7;
    car_seen_s8 <= car_seen_kept_s7;
    car_agree_s8 <= car_agree_s7;
    car_miss_s8 <= car_miss_s7;
    car_found_s8 <= car_found_new_s7;
    car_fill_s8 <= car_fill_new_s7;
    car_sync_en_s8 <= car_sync_en_s7;
    car_sync_slip_s8 <= car_sync_slip_s7;
    car_copy_s8 <= car_copy_new_s7;
    car_fine_s8 <= car_step_s7 ? car_fine_new_s7 : car_fine_s7;
    car_hist_s8 <= car_hist_next_s7;
    car_agree_sum_s8 <= car_agree_sum_s7;
    car_freq_hi_s8 <= car_freq_hi_s7;
    car_ref_p_s8 <= car_ref_p_s7 + car_turn_s7;
    car_ref_z_s8 <= car_ref_z_s7;
    car_phase_w_s8 <= car_phase_w_s7;
    car_freq_w_s8 <= car_freq_w_s7;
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

  // agreement, range and the reference difference
  wire car_8psk_s8 = (car_mod_s8 != MCD_MOD_BPSK) && (car_mod_s8 != MCD_MOD_QPSK);
  wire [33:0] car_agree_abs_s8 = car_agree_sum_s8[33] ? -car_agree_sum_s8 : car_agree_sum_s8;
  wire car_agree_now_s8 = car_agree_abs_s8 < (car_8psk_s8 ? CAR_AGREE_8PSK : CAR_AGREE_BQ);
  wire signed [33:0] car_total_s8 = {car_copy_s8[CAR_COPY_W-1], car_copy_s8, 1'b0} + car_freq_hi_s8;
  wire [CAR_PHASE_W-1:0] car_ref_d_s8 = car_phase_w_s8 - car_ref_p_s8;

  reg car_vld_s9;
  reg [MCD_HDR_W-1:0] car_hdr_s9;
  reg [1:0] car_m_s9;
  reg car_8psk_s9;
  reg [7:0] car_gear_s9;
  reg [MCD_SW-1:0] car_fb_err_i_s9;
  reg [MCD_SW-1:0] car_fb_err_q_s9;
  reg signed [MCD_SW-1:0] car_yi_s9;
  reg signed [MCD_SW-1:0] car_yq_s9;
  reg signed [CAR_METRIC_W-1:0] car_metric_s9;
  reg car_track_s9;
  reg [CAR_SYM_W-1:0] car_sym_s9;
  reg [CAR_COUNT_W-1:0] car_count_s9;
  reg [CAR_COUNT_W-1:0] car_rel_s9;
  reg car_run_s9;
  reg car_check_s9;
  reg car_lock_s9;
  reg [1:0] car_armed_s9;
  reg car_settled_s9;
  reg car_seen_s9;
  reg car_agree_s9;
  reg car_miss_s9;
  reg car_found_s9;
  reg [4:0] car_fill_s9;
  reg car_sync_en_s9;
  reg car_sync_slip_s9;
  reg [CAR_COPY_W-1:0] car_copy_s9;
  reg [CAR_FINE_W-1:0] car_fine_s9;
  reg [CAR_SYNC_HIST_W-1:0] car_hist_s9;
  reg signed [33:0] car_total_s9;
  reg [CAR_PHASE_W-1:0] car_ref_p_s9;
  reg [CAR_PHASE_W-1:0] car_ref_d_s9;
  reg [CAR_REF_Z_W-1:0] car_ref_z_s9;
  reg [CAR_PHASE_W-1:0] car_phase_w_s9;
  // the reference frequency keeps 40 of the 48 integrator bits
  /* verilator lint_off UNUSEDSIGNAL */
  reg [CAR_FREQ_W-1:0] car_freq_w_s9;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      car_vld_s9 <= 1'b0;
    end else begin
      car_vld_s9 <= car_vld_s8;
    end
  end

  always @(posedge clk) begin
    car_hdr_s9 <= car_hdr_s8;
    car_m_s9 <= car_m_s8;
    car_8psk_s9 <= car_8psk_s8;
    car_gear_s9 <= car_gear_s8;
    car_fb_err_i_s9 <= car_fb_sat_i_s8;
    car_fb_err_q_s9 <= car_fb_sat_q_s8;
    car_yi_s9 <= car_yi_s8;
    car_yq_s9 <= car_yq_s8;
    car_metric_s9 <= car_metric_new_s8;
    car_track_s9 <= car_track_s8;
    car_sym_s9 <= car_sym_s8;
    car_count_s9 <= car_count_s8;
    car_rel_s9 <= car_rel_s8;
    car_run_s9 <= car_run_s8;
    car_check_s9 <= car_check_s8;
    car_lock_s9 <= car_lock_s8;
    car_armed_s9 <= car_armed_s8;
    car_settled_s9 <= car_settled_s8;
    car_seen_s9 <= car_seen_s8;
    car_agree_s9 <= car_check_s8 ? car_agree_now_s8 : car_agree_s8;
    car_miss_s9 <= car_miss_s8;
    car_found_s9 <= car_found_s8;
    car_fill_s9 <= car_fill_s8;
    car_sync_en_s9 <= car_sync_en_s8;
    car_sync_slip_s9 <= car_sync_slip_s8;
    car_copy_s9 <= car_copy_s8;
    car_fine_s9 <= car_fine_s8;
    car_hist_s9 <= car_hist_s8;
    car_total_s9 <= car_total_s8;
    car_ref_p_s9 <= car_ref_p_s8;
    car_ref_d_s9 <= car_ref_d_s8;
    car_ref_z_s9 <= car_ref_z_s8;
    car_phase_w_s9 <= car_phase_w_s8;
    car_freq_w_s9 <= car_freq_w_s8;
  end

  // gear shift with hysteresis
  wire signed [CAR_METRIC_W:0] car_gear_enter_s9 = {
    3'b000, car_gear_s9, {CAR_GEAR_ENTER_SHIFT{1'b0}}
  };
  wire signed [CAR_METRIC_W:0] car_gear_leave_s9 = {
    4'b0000, car_gear_s9, {CAR_GEAR_LEAVE_SHIFT{1'b0}}
  };
  wire signed [CAR_METRIC_W:0] car_metric_ext_s9 = {car_metric_s9[CAR_METRIC_W-1], car_metric_s9};
  // the gear shift waits until the integrator has settled from the phase pull-in
  wire car_track_new_s9 = car_run_s9 && (car_track_s9 ? (car_metric_ext_s9 >= car_gear_leave_s9) :
      (car_settled_s9 && (car_metric_ext_s9 >= car_gear_enter_s9)));
  wire [CAR_METRIC_W-1:0] car_metric_w_s9 = car_run_s9 ? car_metric_s9 : {CAR_METRIC_W{1'b0}};

  // lock, loss of lock and restart
  wire [33:0] car_total_abs_s9 = car_total_s9[33] ? -car_total_s9 : car_total_s9;
  wire car_in_range_s9 = car_total_abs_s9 <= (car_8psk_s9 ? CAR_RANGE_8PSK : CAR_RANGE_BQ);
  wire car_lock_new_s9 = car_run_s9 && car_track_new_s9 && car_agree_s9 && car_in_range_s9 &&
      (!car_sync_en_s9 || car_found_s9);
  wire car_check_miss_s9 = car_check_s9 && !car_lock_new_s9;
  // lock may drop between checks; two failing checks in a row restart acquisition
  wire car_restart_s9 = car_check_miss_s9 && car_miss_s9;
  wire car_miss_next_s9 = !car_restart_s9 && (car_check_s9 ? car_check_miss_s9 : car_miss_s9);
  wire car_run_set_s9 = !car_run_s9 && (car_rel_s9 == CAR_RUN_OFFSET[CAR_COUNT_W-1:0]);
  wire [CAR_COUNT_W-1:0] car_count_next_s9 = car_restart_s9 ? {CAR_COUNT_W{1'b0}} :
      car_count_s9 + 1'b1;
  wire car_run_next_s9 = !car_restart_s9 && (car_run_s9 || car_run_set_s9);
  wire car_settled_next_s9 = !car_restart_s9 &&
      (car_settled_s9 || (car_run_s9 && (car_rel_s9 == CAR_SETTLE_OFFSET[CAR_COUNT_W-1:0])));

  // slow reference of the locked phase
  // armed at the second lock check the channel passes already locked, so that
  // the reference starts from an integrator settled after the gear shift
  wire car_ref_on_s9 = (car_armed_s9 == 2'd2) && car_lock_s9 && car_run_s9;
  wire car_armed_step_s9 = car_check_s9 && car_lock_s9 && car_lock_new_s9 && (car_armed_s9 != 2'd2);
  wire [1:0] car_armed_new_s9 = car_restart_s9 ? 2'd0 : car_armed_s9 + {1'b0, car_armed_step_s9};
  wire signed [CAR_PHASE_W-1:0] car_ref_d_signed_s9 = car_ref_d_s9;
  reg signed [CAR_PHASE_W-1:0] car_ref_half_s9;
  reg signed [CAR_PHASE_W-1:0] car_ref_sector_s9;

  always @(*) begin
    case (car_m_s9)
      2'd1: begin
        car_ref_half_s9   = 32'sh40000000;
        car_ref_sector_s9 = 32'sh80000000;
      end
      2'd2: begin
        car_ref_half_s9   = 32'sh20000000;
        car_ref_sector_s9 = 32'sh40000000;
      end
      default: begin
        car_ref_half_s9   = 32'sh10000000;
        car_ref_sector_s9 = 32'sh20000000;
      end
    endcase
  end

  wire car_ref_up_s9 = car_ref_d_signed_s9 >= car_ref_half_s9;
  wire car_ref_down_s9 = car_ref_d_signed_s9 < -car_ref_half_s9;
  wire [CAR_PHASE_W-1:0] car_ref_jump_s9 = car_ref_up_s9 ? car_ref_sector_s9 :
      car_ref_down_s9 ? -car_ref_sector_s9 : {CAR_PHASE_W{1'b0}};
  wire signed [CAR_PHASE_W-1:0] car_ref_err_s9 = car_ref_d_s9 - car_ref_jump_s9;
  wire signed [CAR_PHASE_W-1:0] car_ref_kp_s9 = car_ref_err_s9 >>> CAR_REF_KP_SHIFT;
  wire [CAR_PHASE_W-1:0] car_ref_r_new_s9 = car_ref_on_s9 ?
      car_ref_p_s9 + car_ref_jump_s9 + car_ref_kp_s9 : car_phase_w_s9;
  wire signed [CAR_REF_Z_W-1:0] car_ref_err_wide_s9 = {
    {(CAR_REF_Z_W - CAR_PHASE_W) {car_ref_err_s9[CAR_PHASE_W-1]}}, car_ref_err_s9
  };
  wire signed [CAR_REF_Z_W-1:0] car_ref_ki_s9 = car_ref_err_wide_s9 >>> CAR_REF_KI_SHIFT;
  wire [CAR_REF_Z_W-1:0] car_ref_z_new_s9 = car_ref_on_s9 ?
      car_ref_z_s9 + car_ref_ki_s9 :
      car_freq_w_s9[CAR_FREQ_W-1:CAR_FREQ_W-CAR_REF_Z_W];
  wire car_loop_slip_s9 = car_ref_on_s9 && (car_ref_up_s9 || car_ref_down_s9);

  assign car_st_we_s9 = car_vld_s9;
  assign car_st_waddr_s9 = car_hdr_s9[MCD_HDR_CH_LSB+:AW];
  assign car_st_wdata_s9 = {
    !car_restart_s9 && (car_seen_s9 || car_loop_slip_s9),
    car_settled_next_s9,
    car_armed_new_s9,
    car_fine_s9,
    car_copy_s9,
    car_restart_s9 ? 5'd0 : car_fill_s9,
    !car_restart_s9 && car_found_s9,
    car_miss_next_s9,
    !car_restart_s9 && car_agree_s9,
    car_lock_new_s9,
    car_run_next_s9,
    car_count_next_s9,
    car_sym_s9 + 1'b1,
    car_track_new_s9,
    car_metric_w_s9
  };
  assign car_sy_wdata_s9 = {car_ref_z_new_s9, car_ref_r_new_s9, car_hist_s9};

  // coarse word of the estimate
  wire [CAR_COPY_W-1:0] car_est_word_s9;

  mcd_car_word u_est_word (
      .word_fine(car_fine_s9),
      .word_m(car_m_s9),
      .word_coarse(car_est_word_s9)
  );

  // symbol output, feedback and estimate
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      car_vld <= 1'b0;
      car_fb_vld <= 1'b0;
      car_est_vld <= 1'b0;
    end else begin
      car_vld <= car_vld_s9;
      car_fb_vld <= car_vld_s9;
      car_est_vld <= car_vld_s9 && !car_run_s9 && (car_rel_s9 == CAR_SEND_OFFSET[CAR_COUNT_W-1:0]);
    end
  end

  always @(posedge clk) begin
    car_hdr <= car_hdr_s9;
    car_i <= car_yi_s9;
    car_q <= car_yq_s9;
    car_lock <= car_lock_new_s9;
    car_track <= car_track_new_s9;
    car_slip <= car_loop_slip_s9 || car_sync_slip_s9;
    car_fb_ch <= car_hdr_s9[MCD_HDR_CH_LSB+:MCD_CH_W];
    car_fb_sym <= car_sym_s9;
    car_fb_err_i <= car_fb_err_i_s9;
    car_fb_err_q <= car_fb_err_q_s9;
    car_fb_track <= car_track_new_s9;
    car_fb_epoch <= car_hdr_s9[MCD_HDR_EPOCH_LSB+:MCD_EPOCH_W];
    car_fb_rcnt <= car_rcnt_s9;
    car_est_ch <= car_hdr_s9[MCD_HDR_CH_LSB+:MCD_CH_W];
    car_est_epoch <= car_hdr_s9[MCD_HDR_EPOCH_LSB+:MCD_EPOCH_W];
    car_est_rcnt <= car_rcnt_s9;
    car_est_sym <= car_sym_s9;
    car_est_freq <= car_est_word_s9;
  end

endmodule
