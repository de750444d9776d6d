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
    car_check_s7,
    car_code_s7,
    car_coh_s7,
    car_copy_s7,
    car_copy_new_s7,
    car_count_s7,
    car_fill_new_s7,
    car_fine_new_s7,
    car_fine_s7,
    car_word_before_s7,
    car_word_new_s7,
    car_fref_s7,
    car_freq_hi_s7,
    car_freq_new_s7,
    car_gear_s7,
    car_hdr_s7,
    car_lock_s7,
    car_long_c_s7,
    car_long_s_s7,
    car_codes_s7,
    car_low_s7,
    car_m_s7,
    car_miss_s7,
    car_mod_s7,
    car_oct_s7,
    car_oct_valid_s7,
    car_prev_vld_new_s7,
    car_prev_rot_new_s7,
    car_rcnt_s9,
    car_rise_s7,
    car_rel_s7,
    car_reject_s7,
    car_preload_s7,
    car_incoh_s7,
    car_run_s7,
    car_run_cnt_s7,
    car_run_sign_s7,
    car_seen_s7,
    car_note_s7,
    car_short_c_s7,
    car_short_s_s7,
    car_since_s7,
    car_step_s7,
    car_sym_s7,
    car_sync_en_s7,
    car_sync_slip_s7,
    car_sync_hit_s7,
    car_sync_rot_s7,
    car_sync_turn_s7,
    car_track_s7,
    car_turn_pos_s7,
    car_valid_s7,
    car_vld_s7,
    car_xi_s7,
    car_xq_s7,
    car_yi_s7,
    car_yq_s7,
    car_keep_s9,
    car_est_ch,
    car_est_freq,
    car_est_acq,
    car_est_rcnt,
    car_est_sym,
    car_est_vld,
    car_fb_ch,
    car_fb_err_i,
    car_fb_err_q,
    car_fb_rcnt,
    car_fb_sym,
    car_fb_track,
    car_fb_vld,
    car_hdr,
    car_i,
    car_lock,
    car_carlock,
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
  input wire car_check_s7;
  input wire [CAR_CODE_W-1:0] car_code_s7;
  input wire car_coh_s7;
  input wire [CAR_COPY_W-1:0] car_copy_s7;
  input wire [CAR_COPY_W-1:0] car_copy_new_s7;
  input wire [CAR_COUNT_W-1:0] car_count_s7;
  input wire [CAR_FILL_W-1:0] car_fill_new_s7;
  input wire [CAR_FINE_W-1:0] car_fine_new_s7;
  input wire [CAR_FINE_W-1:0] car_fine_s7;
  input wire car_word_before_s7;
  input wire car_word_new_s7;
  input wire [CAR_PHASE_W-1:0] car_fref_s7;
  input signed [CAR_AGREE_W-1:0] car_freq_hi_s7;
  input wire [CAR_PHASE_W-1:0] car_freq_new_s7;
  input wire [CAR_GEAR_W-1:0] car_gear_s7;
  input wire [MCD_HDR_W-1:0] car_hdr_s7;
  input wire car_lock_s7;
  input wire [CAR_LONG_W-1:0] car_long_c_s7;
  input wire [CAR_LONG_W-1:0] car_long_s_s7;
  input wire [2*CAR_CODE_W-1:0] car_codes_s7;
  input wire [CAR_LOW_W-1:0] car_low_s7;
  input wire [CAR_ORDER_W-1:0] car_m_s7;
  input wire [CAR_MISS_W-1:0] car_miss_s7;
  input wire [MCD_MOD_W-1:0] car_mod_s7;
  input wire [CAR_OCT_W-1:0] car_oct_s7;
  input wire car_oct_valid_s7;
  input wire car_prev_vld_new_s7;
  input wire [CAR_INDEX_W-1:0] car_prev_rot_new_s7;
  input wire [MCD_RCNT_W-1:0] car_rcnt_s9;
  output wire car_rise_s7;
  input wire [CAR_COUNT_W-1:0] car_rel_s7;
  input wire car_reject_s7;
  input wire car_preload_s7;
  input wire car_incoh_s7;
  input wire car_run_s7;
  input wire [CAR_RUN_W-1:0] car_run_cnt_s7;
  input wire car_run_sign_s7;
  input wire car_seen_s7;
  input wire [CAR_NOTE_W-1:0] car_note_s7;
  input wire [CAR_SHORT_W-1:0] car_short_c_s7;
  input wire [CAR_SHORT_W-1:0] car_short_s_s7;
  input wire [CAR_SINCE_W-1:0] car_since_s7;
  input wire car_step_s7;
  input wire [CAR_SYM_W-1:0] car_sym_s7;
  input wire car_sync_en_s7;
  input wire car_sync_slip_s7;
  input wire car_sync_hit_s7;
  input wire [CAR_INDEX_W-1:0] car_sync_rot_s7;
  input wire car_sync_turn_s7;
  input wire car_track_s7;
  input wire [CAR_TURN_W-1:0] car_turn_pos_s7;
  input wire car_valid_s7;
  input wire car_vld_s7;
  input signed [MCD_SW-1:0] car_xi_s7;
  input signed [MCD_SW-1:0] car_xq_s7;
  input signed [MCD_SW-1:0] car_yi_s7;
  input signed [MCD_SW-1:0] car_yq_s7;

  // symbol output, feedback, estimate and status write
  output wire car_keep_s9;
  output reg [MCD_CH_W-1:0] car_est_ch;
  output reg [MCD_CFREQ_W-1:0] car_est_freq;
  output reg car_est_acq;
  output reg [MCD_RCNT_W-1:0] car_est_rcnt;
  output reg [MCD_FB_SYM_W-1:0] car_est_sym;
  output reg car_est_vld;
  output reg [MCD_CH_W-1:0] car_fb_ch;
  output reg [MCD_SW-1:0] car_fb_err_i;
  output reg [MCD_SW-1:0] car_fb_err_q;
  output reg [MCD_RCNT_W-1:0] car_fb_rcnt;
  output reg [MCD_FB_SYM_W-1:0] car_fb_sym;
  output reg car_fb_track;
  output reg car_fb_vld;
  output reg [MCD_HDR_W-1:0] car_hdr;
  output reg [MCD_SW-1:0] car_i;
  output reg car_lock;
  output reg car_carlock;
  output reg [MCD_SW-1:0] car_q;
  output reg car_slip;
  output wire [((NUM_CHANNELS>1)?$clog2(NUM_CHANNELS) : 1)-1:0] car_st_waddr_s9;
  output wire [CAR_ST_W-1:0] car_st_wdata_s9;
  output wire car_st_we_s9;
  output wire [CAR_SY_W-1:0] car_sy_wdata_s9;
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

  // coherent rule on the long sums, with the phasor length taken as the larger part plus half the smaller
  function coh_rule;
    input signed [CAR_LONG_W-1:0] sum_c;
    input signed [CAR_LONG_W-1:0] sum_s;
    reg [CAR_LONG_W-1:0] abs_c;
    reg [CAR_LONG_W-1:0] abs_s;
    reg [  CAR_LONG_W:0] length;
    begin
      abs_c = sum_c[CAR_LONG_W-1] ? -sum_c : sum_c;
      abs_s = sum_s[CAR_LONG_W-1] ? -sum_s : sum_s;
      length = (abs_c > abs_s) ? ({1'b0, abs_c} + {2'b00, abs_s[CAR_LONG_W-1:1]}) :
          ({1'b0, abs_s} + {2'b00, abs_c[CAR_LONG_W-1:1]});
      coh_rule = (sum_c >= $signed(CAR_COH_MIN[CAR_LONG_W-1:0])) || (
          (sum_c >= $signed(CAR_COH_LOW[CAR_LONG_W-1:0])) && (length >= CAR_COH_MAG[CAR_LONG_W:0]));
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

  // hard-limited M-th power of the symbol, c from 256 abs(e) < K r and s from the sign of e
  wire [CAR_ERR_W-1:0] car_abs_e_s7 = car_e_s7[CAR_ERR_W-1] ? -car_e_s7 : car_e_s7;
  wire [CAR_HIT_CMP_W-1:0] car_rad_wide_s7 = {{(CAR_HIT_CMP_W - MCD_SW) {1'b0}}, car_rad_s7};
  wire [CAR_HIT_CMP_W-1:0] car_rad106_s7 = ((car_rad_wide_s7 << 6) + (car_rad_wide_s7 << 5)) +
      ((car_rad_wide_s7 << 3) + (car_rad_wide_s7 << 1));
  wire [CAR_HIT_CMP_W-1:0] car_rad51_s7 = ((car_rad_wide_s7 << 5) + (car_rad_wide_s7 << 4)) +
      ((car_rad_wide_s7 << 1) + car_rad_wide_s7);
  wire [CAR_HIT_CMP_W-1:0] car_rad_k_s7 = (car_mod_s7 == MCD_MOD_BPSK) ?
      (car_rad_wide_s7 << CAR_HIT_TAN_SHIFT) : (car_mod_s7 == MCD_MOD_QPSK) ? car_rad106_s7 :
      car_rad51_s7;
  wire [CAR_HIT_CMP_W-1:0] car_abs_e_scaled_s7 = {car_abs_e_s7, {CAR_HIT_TAN_SHIFT{1'b0}}};
  wire car_hit_s7 = car_abs_e_scaled_s7 < car_rad_k_s7;
  wire car_ahead_s7 = !car_e_s7[CAR_ERR_W-1];

  // agreement and range, compared against both bounds to keep the abs out of the path
  wire car_8psk_s7 = (car_mod_s7 != MCD_MOD_BPSK) && (car_mod_s7 != MCD_MOD_QPSK);
  wire signed [CAR_AGREE_W-1:0] car_agree_max_s7 = car_8psk_s7 ? CAR_AGREE_8PSK : CAR_AGREE_BQ;
  wire car_agree_now_s7 = (car_agree_sum_s7 < car_agree_max_s7) &&
      (car_agree_sum_s7 > -car_agree_max_s7);
  wire signed [CAR_AGREE_W-1:0] car_range_s7 = CAR_RANGE;
  wire signed [CAR_AGREE_W-1:0] car_total_s7 = {car_copy_s7[CAR_COPY_W-1], car_copy_s7, 1'b0} +
      car_freq_hi_s7;
  wire car_in_range_s7 = (car_total_s7 <= car_range_s7) && (car_total_s7 >= -car_range_s7);
  wire car_agree_new_s7 = car_check_s7 ? car_agree_now_s7 : car_agree_s7;
  wire signed [CAR_AGREE_W-1:0] car_hold_max_s7 = car_8psk_s7 ? CAR_HOLD_8PSK : CAR_HOLD_BQ;
  wire car_hold_s7 = !car_check_s7 ||
      ((car_agree_sum_s7 < car_hold_max_s7) && (car_agree_sum_s7 > -car_hold_max_s7));

  // Rising symbol of the carrier lock. The coherent flag can only be set with the
  // tracking flag already set, and the sums of the long close include this symbol's
  // terms, so the rule is formed for all four terms and the hit and side pick one.
  wire car_long_close_s7 = car_run_s7 && (car_count_s7[CAR_LONG_LOG-1:0] == {CAR_LONG_LOG{1'b1}});
  wire signed [CAR_LONG_W-1:0] car_long_c_up_s7 = car_long_c_s7 + 1'b1;
  wire signed [CAR_LONG_W-1:0] car_long_c_down_s7 = car_long_c_s7 - 1'b1;
  wire signed [CAR_LONG_W-1:0] car_long_s_up_s7 = car_long_s_s7 + 1'b1;
  wire signed [CAR_LONG_W-1:0] car_long_s_down_s7 = car_long_s_s7 - 1'b1;
  wire [3:0] car_coh_terms_s7 = {
    coh_rule(car_long_c_up_s7, car_long_s_up_s7),
    coh_rule(car_long_c_up_s7, car_long_s_down_s7),
    coh_rule(car_long_c_down_s7, car_long_s_up_s7),
    coh_rule(car_long_c_down_s7, car_long_s_down_s7)
  };
  wire car_coh_new_s7 = car_long_close_s7 ?
      (car_track_s7 && car_coh_terms_s7[{car_hit_s7, car_ahead_s7}]) : car_coh_s7;
  assign car_rise_s7 = car_run_s7 && !car_lock_s7 && car_track_s7 && car_coh_new_s7 &&
      car_agree_new_s7 && car_in_range_s7;

  reg car_vld_s8;
  reg [MCD_HDR_W-1:0] car_hdr_s8;
  reg [CAR_ORDER_W-1:0] car_m_s8;
  reg [CAR_GEAR_W-1:0] car_gear_s8;
  reg [2*CAR_CODE_W-1:0] car_codes_s8;
  reg signed [CAR_FB_TERM_W-1:0] car_fbp_i_s8;
  reg signed [CAR_FB_TERM_W-1:0] car_fbp_q_s8;
  reg signed [MCD_SW-1:0] car_xi_s8;
  reg signed [MCD_SW-1:0] car_xq_s8;
  reg signed [MCD_SW-1:0] car_yi_s8;
  reg signed [MCD_SW-1:0] car_yq_s8;
  reg car_hit_s8;
  reg car_ahead_s8;
  reg car_track_s8;
  reg [CAR_CODE_W-1:0] car_code_s8;
  reg [CAR_SYM_W-1:0] car_sym_s8;
  reg [CAR_COUNT_W-1:0] car_count_s8;
  reg [CAR_COUNT_W-1:0] car_rel_s8;
  reg car_run_s8;
  reg car_check_s8;
  reg car_reject_s8;
  reg car_preload_s8;
  reg car_incoh_s8;
  reg car_lock_s8;
  reg car_seen_s8;
  reg [CAR_NOTE_W-1:0] car_note_s8;
  reg car_sync_turn_s8;
  reg car_sync_zero_s8;
  reg [CAR_INDEX_W-1:0] car_sync_rot_s8;
  reg car_agree_s8;
  reg car_hold_s8;
  reg [CAR_MISS_W-1:0] car_miss_s8;
  reg car_word_s8;
  reg car_word_before_s8;
  reg car_rise_s8;
  reg [CAR_FILL_W-1:0] car_fill_s8;
  reg car_sync_en_s8;
  reg car_sync_slip_s8;
  reg [CAR_COPY_W-1:0] car_copy_s8;
  reg [CAR_FINE_W-1:0] car_fine_s8;
  reg [CAR_PHASE_W-1:0] car_freq_new_hi_s8;
  reg [CAR_PHASE_W-1:0] car_fref_s8;
  reg car_valid_s8;
  reg signed [CAR_LONG_W-1:0] car_long_c_s8;
  reg signed [CAR_LONG_W-1:0] car_long_s_s8;
  reg car_coh_s8;
  reg [CAR_LOW_W-1:0] car_low_s8;
  reg signed [CAR_SHORT_W-1:0] car_short_c_s8;
  reg signed [CAR_SHORT_W-1:0] car_short_s_s8;
  reg [CAR_OCT_W-1:0] car_oct_s8;
  reg car_oct_valid_s8;
  reg car_prev_vld_s8;
  reg [CAR_INDEX_W-1:0] car_prev_rot_s8;
  reg signed [CAR_TURN_W-1:0] car_turn_pos_s8;
  reg [CAR_RUN_W-1:0] car_run_cnt_s8;
  reg car_run_sign_s8;
  reg [CAR_SINCE_W-1:0] car_since_s8;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      car_vld_s8 <= 1'b0;
    end else begin
      car_vld_s8 <= car_vld_s7;
    end
  end

  always @(posedge clk) begin
    car_hdr_s8 <= car_hdr_s7;
    car_m_s8 <= car_m_s7;
    car_gear_s8 <= car_gear_s7;
    car_codes_s8 <= car_codes_s7;
    car_fbp_i_s8 <= car_fbp_i_s7;
    car_fbp_q_s8 <= car_fbp_q_s7;
    car_xi_s8 <= car_xi_s7;
    car_xq_s8 <= car_xq_s7;
    car_yi_s8 <= car_yi_s7;
    car_yq_s8 <= car_yq_s7;
    car_hit_s8 <= car_hit_s7;
    car_ahead_s8 <= car_ahead_s7;
    car_track_s8 <= car_track_s7;
    car_code_s8 <= car_code_s7;
    car_sym_s8 <= car_sym_s7;
    car_count_s8 <= car_count_s7;
    car_rel_s8 <= car_rel_s7;
    car_run_s8 <= car_run_s7;
    car_check_s8 <= car_check_s7;
    car_reject_s8 <= car_reject_s7;
    car_preload_s8 <= car_preload_s7;
    car_incoh_s8 <= car_incoh_s7;
    car_lock_s8 <= car_lock_s7;
    car_seen_s8 <= car_seen_s7;
    car_note_s8 <= car_note_s7;
    car_sync_turn_s8 <= car_sync_turn_s7;
    car_sync_zero_s8 <= car_sync_hit_s7 && (car_sync_rot_s7 == {CAR_INDEX_W{1'b0}});
    car_sync_rot_s8 <= car_sync_rot_s7;
    car_agree_s8 <= car_agree_new_s7;
    car_hold_s8 <= car_hold_s7;
    car_miss_s8 <= car_miss_s7;
    car_word_s8 <= car_word_new_s7;
    car_word_before_s8 <= car_word_before_s7;
    car_rise_s8 <= car_rise_s7;
    car_fill_s8 <= car_fill_new_s7;
    car_sync_en_s8 <= car_sync_en_s7;
    car_sync_slip_s8 <= car_sync_slip_s7;
    car_copy_s8 <= car_copy_new_s7;
    car_fine_s8 <= car_step_s7 ? car_fine_new_s7 : car_fine_s7;
    car_freq_new_hi_s8 <= car_freq_new_s7;
    car_fref_s8 <= car_fref_s7;
    car_valid_s8 <= car_valid_s7;
    car_long_c_s8 <= car_long_c_s7;
    car_long_s_s8 <= car_long_s_s7;
    car_coh_s8 <= car_coh_s7;
    car_low_s8 <= car_low_s7;
    car_short_c_s8 <= car_short_c_s7;
    car_short_s_s8 <= car_short_s_s7;
    car_oct_s8 <= car_oct_s7;
    car_oct_valid_s8 <= car_oct_valid_s7;
    car_prev_vld_s8 <= car_prev_vld_new_s7;
    car_prev_rot_s8 <= car_prev_rot_new_s7;
    car_turn_pos_s8 <= car_turn_pos_s7;
    car_run_cnt_s8 <= car_run_cnt_s7;
    car_run_sign_s8 <= car_run_sign_s7;
    car_since_s8 <= car_since_s7;
  end

  // window sums with the symbol's own terms, cleared at each close
  wire signed [CAR_LONG_W-1:0] car_term_long_s8 = car_hit_s8 ? 10'sd1 : -10'sd1;
  wire signed [CAR_LONG_W-1:0] car_side_long_s8 = car_ahead_s8 ? 10'sd1 : -10'sd1;
  wire signed [CAR_SHORT_W-1:0] car_term_short_s8 = car_hit_s8 ? 8'sd1 : -8'sd1;
  wire signed [CAR_SHORT_W-1:0] car_side_short_s8 = car_ahead_s8 ? 8'sd1 : -8'sd1;
  wire signed [CAR_LONG_W-1:0] car_long_c_new_s8 = car_long_c_s8 + car_term_long_s8;
  wire signed [CAR_LONG_W-1:0] car_long_s_new_s8 = car_long_s_s8 + car_side_long_s8;
  wire signed [CAR_SHORT_W-1:0] car_short_c_new_s8 = car_short_c_s8 + car_term_short_s8;
  wire signed [CAR_SHORT_W-1:0] car_short_s_new_s8 = car_short_s_s8 + car_side_short_s8;
  wire car_long_close_s8 = car_run_s8 && (car_count_s8[CAR_LONG_LOG-1:0] == {CAR_LONG_LOG{1'b1}});
  wire car_short_close_s8 = car_run_s8 && (car_count_s8[CAR_SHORT_LOG-1:0] == {CAR_SHORT_LOG{1'b1}});

  // a turn by up to M/2 undoes an upward jump, one by M/2 or more a downward one
  wire [CAR_INDEX_W-1:0] car_half_s8 = 3'd1 << (car_m_s8 - 2'd1);

  // drift of the integrator over the window against the next code's tolerance
  wire [CAR_CODE_W-1:0] car_acq_s8 = car_codes_s8[MCD_LOOP_CAR_ACQ_LSB+:CAR_CODE_W];
  wire [CAR_CODE_W-1:0] car_trk_s8 = car_codes_s8[MCD_LOOP_CAR_TRK_LSB+:CAR_CODE_W];
  wire [CAR_CODE_W-1:0] car_next_s8 = (car_code_s8 < car_trk_s8) ? car_code_s8 + 1'b1 :
      (car_code_s8 > car_trk_s8) ? car_code_s8 - 1'b1 : car_code_s8;
  wire signed [CAR_PHASE_W:0] car_drift_s8 = $signed(
      {car_freq_new_hi_s8[CAR_PHASE_W-1], car_freq_new_hi_s8}
  ) - $signed(
      {car_fref_s8[CAR_PHASE_W-1], car_fref_s8}
  );
  wire [CAR_PHASE_W:0] car_drift_abs_s8 = car_drift_s8[CAR_PHASE_W] ? -car_drift_s8 : car_drift_s8;
  wire [4:0] car_tol_shift_s8 = CAR_TOL_BASE[4:0] - {3'd0, car_m_s8} - {1'b0, car_next_s8};
  wire [CAR_TOL_W-1:0] car_tol_s8 = {{(CAR_TOL_W - CAR_GEAR_W) {1'b0}}, car_gear_s8} << car_tol_shift_s8;
  wire car_still_s8 = car_drift_abs_s8 < {{(CAR_PHASE_W + 1 - CAR_TOL_W) {1'b0}}, car_tol_s8};

  // estimate kept inside the pull-in range, else the word returns to zero
  wire [CAR_COPY_W-1:0] car_send_word_s8;

  mcd_car_word u_send_word (
      .word_fine(car_fine_s8),
      .word_m(car_m_s8),
      .word_coarse(car_send_word_s8)
  );

  wire signed [CAR_AGREE_W-1:0] car_send_total_s8 = {
    car_copy_s8[CAR_COPY_W-1], car_copy_s8, 1'b0
  } + {
    car_send_word_s8[CAR_COPY_W-1], car_send_word_s8, 1'b0
  };
  wire [CAR_AGREE_W-1:0] car_send_abs_s8 = car_send_total_s8[CAR_AGREE_W-1] ? -car_send_total_s8 :
      car_send_total_s8;
  wire car_send_s8 = !car_run_s8 && (car_rel_s8 == CAR_SEND_OFFSET[CAR_COUNT_W-1:0]);
  wire car_clamp_s8 = car_send_s8 && (car_send_abs_s8 > CAR_RANGE);
  wire signed [CAR_COPY_W-1:0] car_copy_signed_s8 = car_copy_s8;
  // the shifted copy fits in the 22 bits of f
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [CAR_COPY_W-1:0] car_copy_fine_s8 = car_copy_signed_s8 >>> (5'd15 - {3'd0, car_m_s8});
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CAR_FINE_W-1:0] car_fine_kept_s8 = car_clamp_s8 ? car_copy_fine_s8[CAR_FINE_W-1:0] :
      car_fine_s8;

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
  reg [CAR_ORDER_W-1:0] car_m_s9;
  reg [MCD_SW-1:0] car_fb_err_i_s9;
  reg [MCD_SW-1:0] car_fb_err_q_s9;
  reg signed [MCD_SW-1:0] car_yi_s9;
  reg signed [MCD_SW-1:0] car_yq_s9;
  reg car_track_s9;
  reg [CAR_CODE_W-1:0] car_code_s9;
  reg [CAR_CODE_W-1:0] car_next_s9;
  reg [CAR_CODE_W-1:0] car_acq_s9;
  reg [CAR_CODE_W-1:0] car_trk_s9;
  reg [CAR_SYM_W-1:0] car_sym_s9;
  reg [CAR_COUNT_W-1:0] car_count_s9;
  reg [CAR_COUNT_W-1:0] car_rel_s9;
  reg car_run_s9;
  reg car_check_s9;
  reg car_reject_s9;
  reg car_preload_s9;
  reg car_incoh_s9;
  reg car_reject_drop_s9;
  reg car_lock_s9;
  reg car_seen_s9;
  reg [CAR_NOTE_W-1:0] car_note_s9;
  reg car_sync_turn_s9;
  reg car_sync_zero_s9;
  reg car_turn_up_s9;
  reg car_turn_down_s9;
  reg car_agree_s9;
  reg car_hold_s9;
  reg [CAR_MISS_W-1:0] car_miss_s9;
  reg car_word_s9;
  reg car_word_before_s9;
  reg car_rise_s9;
  reg [CAR_FILL_W-1:0] car_fill_s9;
  reg car_sync_en_s9;
  reg car_sync_slip_s9;
  reg [CAR_COPY_W-1:0] car_copy_s9;
  reg [CAR_FINE_W-1:0] car_fine_s9;
  reg [CAR_PHASE_W-1:0] car_fref_new_s9;
  reg car_valid_s9;
  reg car_still_s9;
  reg car_long_close_s9;
  reg car_short_close_s9;
  reg signed [CAR_LONG_W-1:0] car_long_c_s9;
  reg signed [CAR_LONG_W-1:0] car_long_s_s9;
  reg car_coh_s9;
  reg [CAR_LOW_W-1:0] car_low_s9;
  reg signed [CAR_SHORT_W-1:0] car_short_c_s9;
  reg signed [CAR_SHORT_W-1:0] car_short_s_s9;
  reg [CAR_OCT_W-1:0] car_oct_s9;
  reg car_oct_valid_s9;
  reg car_prev_vld_s9;
  reg [CAR_INDEX_W-1:0] car_prev_rot_s9;
  reg signed [CAR_TURN_W-1:0] car_turn_pos_s9;
  reg [CAR_RUN_W-1:0] car_run_cnt_s9;
  reg car_run_sign_s9;
  reg [CAR_SINCE_W-1:0] car_since_s9;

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
    car_fb_err_i_s9 <= car_fb_sat_i_s8;
    car_fb_err_q_s9 <= car_fb_sat_q_s8;
    car_yi_s9 <= car_yi_s8;
    car_yq_s9 <= car_yq_s8;
    car_track_s9 <= car_track_s8;
    car_code_s9 <= car_code_s8;
    car_next_s9 <= car_next_s8;
    car_acq_s9 <= car_acq_s8;
    car_trk_s9 <= car_trk_s8;
    car_sym_s9 <= car_sym_s8;
    car_count_s9 <= car_count_s8;
    car_rel_s9 <= car_rel_s8;
    car_run_s9 <= car_run_s8;
    car_check_s9 <= car_check_s8;
    car_reject_s9 <= car_reject_s8 || car_clamp_s8;
    car_preload_s9 <= car_preload_s8;
    car_incoh_s9 <= car_incoh_s8;
    car_reject_drop_s9 <= car_reject_s8 && !car_run_s8 &&
        (car_rel_s8 == CAR_COPY_OFFSET[CAR_COUNT_W-1:0]);
    car_lock_s9 <= car_lock_s8;
    car_seen_s9 <= car_seen_s8;
    car_note_s9 <= car_note_s8;
    car_sync_turn_s9 <= car_sync_turn_s8;
    car_sync_zero_s9 <= car_sync_zero_s8;
    car_turn_up_s9 <= car_sync_rot_s8 <= car_half_s8;
    car_turn_down_s9 <= car_sync_rot_s8 >= car_half_s8;
    car_agree_s9 <= car_agree_s8;
    car_hold_s9 <= car_hold_s8;
    car_miss_s9 <= car_miss_s8;
    car_word_s9 <= car_word_s8;
    car_word_before_s9 <= car_word_before_s8;
    car_rise_s9 <= car_rise_s8;
    car_fill_s9 <= car_fill_s8;
    car_sync_en_s9 <= car_sync_en_s8;
    car_sync_slip_s9 <= car_sync_slip_s8;
    car_copy_s9 <= car_copy_s8;
    car_fine_s9 <= car_fine_kept_s8;
    car_fref_new_s9 <= (car_long_close_s8 || car_preload_s8) ? car_freq_new_hi_s8 : car_fref_s8;
    car_valid_s9 <= car_valid_s8;
    car_still_s9 <= car_still_s8;
    car_long_close_s9 <= car_long_close_s8;
    car_short_close_s9 <= car_short_close_s8;
    car_long_c_s9 <= car_long_c_new_s8;
    car_long_s_s9 <= car_long_s_new_s8;
    car_coh_s9 <= car_coh_s8;
    car_low_s9 <= car_low_s8;
    car_short_c_s9 <= car_short_c_new_s8;
    car_short_s_s9 <= car_short_s_new_s8;
    car_oct_s9 <= car_oct_s8;
    car_oct_valid_s9 <= car_oct_valid_s8;
    car_prev_vld_s9 <= car_prev_vld_s8;
    car_prev_rot_s9 <= car_prev_rot_s8;
    car_turn_pos_s9 <= car_turn_pos_s8;
    car_run_cnt_s9 <= car_run_cnt_s8;
    car_run_sign_s9 <= car_run_sign_s8;
    car_since_s9 <= car_since_s8;
  end

  // gear shift at a long close, one code at a time towards CAR_TRK
  wire car_settle_s9 = car_long_close_s9 && !car_track_s9 && car_valid_s9 && car_still_s9 &&
      (car_long_c_s9 >= $signed(
      CAR_SETTLE_MIN[CAR_LONG_W-1:0]
  ));
  wire [CAR_CODE_W-1:0] car_code_run_s9 = car_settle_s9 ? car_next_s9 : car_code_s9;
  wire car_track_run_s9 = car_track_s9 || (car_settle_s9 && (car_next_s9 == car_trk_s9));

  // coherent flag and the low count of the long window
  wire [CAR_LONG_W-1:0] car_long_abs_c_s9 = car_long_c_s9[CAR_LONG_W-1] ? -car_long_c_s9 : car_long_c_s9;
  wire [CAR_LONG_W-1:0] car_long_abs_s_s9 = car_long_s_s9[CAR_LONG_W-1] ? -car_long_s_s9 : car_long_s_s9;
  wire [CAR_LONG_W:0] car_long_mag_s9 = {1'b0, car_long_abs_c_s9} + {1'b0, car_long_abs_s_s9};
  wire car_coh_run_s9 = car_long_close_s9 ? (car_track_s9 && coh_rule(
      car_long_c_s9, car_long_s_s9
  )) : car_coh_s9;
  wire [CAR_LOW_W-1:0] car_low_run_s9 = car_preload_s9 ? {CAR_LOW_W{1'b0}} :
      !car_long_close_s9 ? car_low_s9 :
      (car_valid_s9 && (car_long_mag_s9 < CAR_LOW_MAX[CAR_LONG_W:0])) ? car_low_s9 + 1'b1 :
      {CAR_LOW_W{1'b0}};
  wire car_low_drop_s9 = car_run_s9 && (car_low_run_s9 == CAR_LOW_DROP[CAR_LOW_W-1:0]);

  // slip detector on the turn of the constellation
  wire [CAR_OCT_W-1:0] car_oct_new_s9;
  wire car_oct_valid_new_s9;
  wire [CAR_TURN_W-1:0] car_turn_pos_new_s9;
  wire [CAR_RUN_W-1:0] car_run_cnt_new_s9;
  wire car_run_sign_new_s9;
  wire [CAR_SINCE_W-1:0] car_since_new_s9;
  wire car_turn_slip_s9;
  wire car_turn_drop_s9;

  mcd_car_slip u_slip (
      .slip_lock(car_lock_s9),
      .slip_close(car_short_close_s9),
      .slip_clear(car_low_s9 == {CAR_LOW_W{1'b0}}),
      .slip_sum_c(car_short_c_s9),
      .slip_sum_s(car_short_s_s9),
      .slip_oct(car_oct_s9),
      .slip_valid(car_oct_valid_s9),
      .slip_turn(car_turn_pos_s9),
      .slip_run(car_run_cnt_s9),
      .slip_sign(car_run_sign_s9),
      .slip_since(car_since_s9),
      .slip_oct_new(car_oct_new_s9),
      .slip_valid_new(car_oct_valid_new_s9),
      .slip_turn_new(car_turn_pos_new_s9),
      .slip_run_new(car_run_cnt_new_s9),
      .slip_sign_new(car_run_sign_new_s9),
      .slip_since_new(car_since_new_s9),
      .slip_flag(car_turn_slip_s9),
      .slip_drop(car_turn_drop_s9)
  );

  // carrier lock is set on the rising symbol and held until a drop
  wire car_hold_drop_s9 = car_check_s9 && !car_hold_s9 &&
      (car_miss_s9 == CAR_HOLD_LIMIT[CAR_MISS_W-1:0]);
  wire car_drop_s9 = car_low_drop_s9 || (car_lock_s9 && (car_turn_drop_s9 || car_hold_drop_s9));
  wire car_lock_new_s9 = car_lock_s9 ? !car_drop_s9 : car_rise_s9;

  // Restart on a drop, at the third failed lock check, or on the symbol that puts
  // a returned estimate into the copy. The last keeps the copy in step with the
  // word of mcd_mf, which takes the estimate at that symbol.
  wire car_check_restart_s9 = car_check_s9 && !car_lock_new_s9 &&
      (car_miss_s9 == CAR_MISS_LIMIT[CAR_MISS_W-1:0]);
  wire car_restart_s9 = car_drop_s9 || car_check_restart_s9 || car_reject_drop_s9;

  // in carrier lock the miss count counts checks past the hold bound
  wire car_check_pass_s9 = car_lock_s9 ? car_hold_s9 : car_lock_new_s9;
  wire car_miss_clear_s9 = car_restart_s9 || (!car_lock_s9 && car_lock_new_s9) ||
      (car_check_s9 && car_check_pass_s9);
  wire [CAR_MISS_W-1:0] car_miss_next_s9 = car_miss_clear_s9 ? {CAR_MISS_W{1'b0}} :
      car_check_s9 ? car_miss_s9 + 1'b1 : car_miss_s9;
  wire car_run_set_s9 = !car_run_s9 && (car_rel_s9 == CAR_RUN_OFFSET[CAR_COUNT_W-1:0]);
  wire [CAR_COUNT_W-1:0] car_count_next_s9 = car_restart_s9 ? {CAR_COUNT_W{1'b0}} :
      car_count_s9 + 1'b1;
  wire car_run_next_s9 = !car_restart_s9 && (car_run_s9 || car_run_set_s9);
  assign car_keep_s9 = car_run_s9 && !car_restart_s9;
  wire [CAR_CODE_W-1:0] car_code_next_s9 = car_keep_s9 ? car_code_run_s9 : car_acq_s9;
  wire car_track_next_s9 = car_keep_s9 && car_track_run_s9;
  wire car_slip_new_s9 = car_run_s9 && car_turn_slip_s9;

  // one slip per carrier jump, whichever of the detector and the word sees it first
  wire car_aged_s9 = car_note_s9[CAR_NOTE_AGED];
  wire [CAR_OWED_W-1:0] car_owed_s9 = car_note_s9[CAR_NOTE_OWED_LSB+:CAR_OWED_W];
  wire car_owed_live_s9 = car_owed_s9 != {CAR_OWED_W{1'b0}};
  wire car_owned_s9 = car_slip_new_s9 && car_owed_live_s9 &&
      (car_run_sign_new_s9 ? car_note_s9[CAR_NOTE_DOWN] : car_note_s9[CAR_NOTE_UP]);
  wire car_counted_s9 = car_slip_new_s9 && !car_owned_s9;
  wire car_det_first_s9 = car_counted_s9 && !car_sync_slip_s9;
  wire car_word_first_s9 = car_sync_slip_s9 && !car_counted_s9;
  wire car_zero_seen_s9 = car_sync_zero_s9 && car_seen_s9;
  wire car_seen_next_s9 = !car_restart_s9 && (car_det_first_s9 ||
      (!car_sync_turn_s9 && car_seen_s9 && !(car_zero_seen_s9 && car_aged_s9)));
  wire car_aged_next_s9 = !car_restart_s9 && !car_det_first_s9 && !car_sync_turn_s9 &&
      (car_zero_seen_s9 ? !car_aged_s9 : car_aged_s9);
  wire car_owed_clear_s9 = car_restart_s9 || (car_sync_slip_s9 ? car_counted_s9 : car_owned_s9);
  wire [CAR_OWED_W-1:0] car_owed_next_s9 = car_owed_clear_s9 ? {CAR_OWED_W{1'b0}} :
      car_sync_slip_s9 ? CAR_OWED_WINDOWS[CAR_OWED_W-1:0] :
      (car_short_close_s9 && car_owed_live_s9) ? car_owed_s9 - 1'b1 : car_owed_s9;
  wire car_owed_next_live_s9 = car_owed_next_s9 != {CAR_OWED_W{1'b0}};
  wire [CAR_NOTE_W-1:0] car_note_next_s9 = {
    car_owed_next_s9,
    car_owed_next_live_s9 && (car_word_first_s9 ? car_turn_down_s9 : car_note_s9[CAR_NOTE_DOWN]),
    car_owed_next_live_s9 && (car_word_first_s9 ? car_turn_up_s9 : car_note_s9[CAR_NOTE_UP]),
    car_aged_next_s9
  };

  // sums and flags written back, cleared at a close and while the loop is held
  wire signed [CAR_LONG_W-1:0] car_long_c_w_s9 = (car_keep_s9 && !car_long_close_s9) ?
      car_long_c_s9 : {CAR_LONG_W{1'b0}};
  wire signed [CAR_LONG_W-1:0] car_long_s_w_s9 = (car_keep_s9 && !car_long_close_s9) ?
      car_long_s_s9 : {CAR_LONG_W{1'b0}};
  wire signed [CAR_SHORT_W-1:0] car_short_c_w_s9 = (car_run_s9 && !car_short_close_s9) ?
      car_short_c_s9 : {CAR_SHORT_W{1'b0}};
  wire signed [CAR_SHORT_W-1:0] car_short_s_w_s9 = (car_run_s9 && !car_short_close_s9) ?
      car_short_s_s9 : {CAR_SHORT_W{1'b0}};
  wire [CAR_PHASE_W-1:0] car_fref_w_s9 = car_keep_s9 ? car_fref_new_s9 : {CAR_PHASE_W{1'b0}};
  wire car_valid_w_s9 = car_keep_s9 && (car_valid_s9 || car_long_close_s9);
  wire car_coh_w_s9 = car_keep_s9 && car_coh_run_s9;
  wire car_incoh_w_s9 = car_keep_s9 && (car_long_close_s9 ? (car_long_c_s9 < $signed(
      CAR_INCOH_MAX[CAR_LONG_W-1:0]
  )) : car_incoh_s9);
  wire [CAR_LOW_W-1:0] car_low_w_s9 = car_keep_s9 ? car_low_run_s9 : {CAR_LOW_W{1'b0}};

  assign car_st_we_s9 = car_vld_s9;
  assign car_st_waddr_s9 = car_hdr_s9[MCD_HDR_CH_LSB+:AW];
  assign car_st_wdata_s9 = {
    car_incoh_w_s9,
    !car_restart_s9 && car_reject_s9,
    car_prev_rot_s9,
    car_keep_s9 && car_prev_vld_s9,
    car_low_w_s9,
    car_coh_w_s9,
    car_long_s_w_s9,
    car_long_c_w_s9,
    car_valid_w_s9,
    car_fref_w_s9,
    car_code_next_s9,
    car_seen_next_s9,
    car_fine_s9,
    car_copy_s9,
    car_restart_s9 ? {CAR_FILL_W{1'b0}} : car_fill_s9,
    !car_restart_s9 && car_word_s9,
    car_miss_next_s9,
    !car_restart_s9 && car_agree_s9,
    car_lock_new_s9,
    car_run_next_s9,
    car_count_next_s9,
    car_track_next_s9
  };
  assign car_sy_wdata_s9 = {
    car_note_next_s9,
    car_since_new_s9,
    car_run_sign_new_s9,
    car_run_cnt_new_s9,
    car_turn_pos_new_s9,
    car_oct_valid_new_s9,
    car_oct_new_s9,
    car_short_s_w_s9,
    car_short_c_w_s9
  };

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
    car_lock <= car_lock_new_s9 && (car_word_before_s9 || !car_sync_en_s9);
    car_carlock <= car_lock_new_s9;
    car_track <= car_track_next_s9;
    car_slip <= car_counted_s9 || car_sync_slip_s9;
    car_fb_ch <= car_hdr_s9[MCD_HDR_CH_LSB+:MCD_CH_W];
    car_fb_sym <= car_sym_s9;
    car_fb_err_i <= car_fb_err_i_s9;
    car_fb_err_q <= car_fb_err_q_s9;
    car_fb_track <= car_track_next_s9;
    car_fb_rcnt <= car_rcnt_s9;
    car_est_ch <= car_hdr_s9[MCD_HDR_CH_LSB+:MCD_CH_W];
    car_est_rcnt <= car_rcnt_s9;
    car_est_sym <= car_sym_s9;
    car_est_freq <= car_est_word_s9;
    car_est_acq <= car_reject_s9;
  end

endmodule
