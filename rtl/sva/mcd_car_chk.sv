module mcd_car_chk #(
    parameter integer NUM_CHANNELS = 8
) (
    clk,
    rst_n,
    eq_vld,
    eq_hdr,
    car_act_epoch_q,
    car_ontime_s0,
    car_eff_flush_s0,
    car_st_re_s5,
    car_st_raddr_s5,
    car_flush_s5,
    car_count_wdata_s9,
    car_best_wdata_s9,
    car_vld_s7,
    car_find_s7,
    car_rot_s7,
    car_word_s7,
    car_seen_s7,
    car_sync_turn_s7,
    car_sync_slip_s7,
    car_establish_s7,
    car_hit_s7,
    car_at_period_s7,
    car_frame_on_s7,
    car_expect_s7,
    car_frame_lose_s7,
    car_sync_en_s7,
    car_rise_s7,
    car_run_s7,
    car_lock_s7,
    car_track_s7,
    car_coh_s7,
    car_fill_s7,
    car_mod_s7,
    car_note_s7,
    car_frame_lock_s7,
    car_period_s7,
    car_loop_state_s7,
    car_restart_s9,
    car_lock_s9,
    car_acq_s9,
    car_det_s9,
    car_det_down_s9,
    car_short_close_s9,
    car_st_wdata_s9,
    car_note_w_s9,
    car_frame_lock_w_s9,
    car_st_flags_s9,
    car_st_waddr_s9,
    car_loop_we_s7,
    car_idx_s0,
    car_loop_waddr_s7,
    car_st_we_s9,
    car_st_long_c_s9,
    car_st_long_s_s9,
    car_sy_short_c_s9,
    car_sy_short_s_s9,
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
    car_est_vld,
    car_est_freq,
    car_est_acq
);

  `include "mcd_defs.vh"
  `include "mcd_car_defs.vh"

  localparam integer N = NUM_CHANNELS;
  localparam integer CHK_AW = (N > 1) ? $clog2(N) : 1;

  input wire clk;
  input wire rst_n;
  input wire eq_vld;
  input wire [MCD_HDR_W-1:0] eq_hdr;
  input wire [NUM_CHANNELS*MCD_EPOCH_W-1:0] car_act_epoch_q;
  input wire car_ontime_s0;
  input wire car_eff_flush_s0;
  input wire car_st_re_s5;
  input wire [CHK_AW-1:0] car_st_raddr_s5;
  input wire car_flush_s5;
  input wire [CAR_SYNC_COUNTS_W-1:0] car_count_wdata_s9;
  input wire [CAR_SYNC_BEST_W-1:0] car_best_wdata_s9;
  input wire car_vld_s7;
  input wire car_find_s7;
  input wire [CAR_INDEX_W-1:0] car_rot_s7;
  input wire car_word_s7;
  input wire car_seen_s7;
  input wire car_sync_turn_s7;
  input wire car_sync_slip_s7;
  input wire car_establish_s7;
  input wire car_hit_s7;
  input wire car_at_period_s7;
  input wire car_frame_on_s7;
  input wire car_expect_s7;
  input wire car_frame_lose_s7;
  input wire car_sync_en_s7;
  input wire car_rise_s7;
  input wire car_run_s7;
  input wire car_lock_s7;
  input wire car_track_s7;
  input wire car_coh_s7;
  input wire [CAR_FILL_W-1:0] car_fill_s7;
  input wire [MCD_MOD_W-1:0] car_mod_s7;
  input wire [CAR_NOTE_W-1:0] car_note_s7;
  input wire car_frame_lock_s7;
  input wire [CAR_FRAME_W-1:0] car_period_s7;
  input wire [CAR_PHASE_W+CAR_FREQ_W-1:0] car_loop_state_s7;
  input wire car_restart_s9;
  input wire car_lock_s9;
  input wire [CAR_CODE_W-1:0] car_acq_s9;
  input wire car_det_s9;
  input wire car_det_down_s9;
  input wire car_short_close_s9;
  input wire [CAR_ST_W-1:0] car_st_wdata_s9;
  input wire [CAR_NOTE_W-1:0] car_note_w_s9;
  input wire car_frame_lock_w_s9;
  input wire [CAR_STATUS_FLAGS_W-1:0] car_st_flags_s9;
  input wire [CHK_AW-1:0] car_st_waddr_s9;
  input wire car_loop_we_s7;
  input wire [CHK_AW-1:0] car_idx_s0;
  input wire [CHK_AW-1:0] car_loop_waddr_s7;
  input wire car_st_we_s9;
  input wire [CAR_LONG_W-1:0] car_st_long_c_s9;
  input wire [CAR_LONG_W-1:0] car_st_long_s_s9;
  input wire [CAR_SHORT_W-1:0] car_sy_short_c_s9;
  input wire [CAR_SHORT_W-1:0] car_sy_short_s_s9;
  input wire car_vld;
  input wire [MCD_HDR_W-1:0] car_hdr;
  input wire [MCD_SW-1:0] car_i;
  input wire [MCD_SW-1:0] car_q;
  input wire car_lock;
  input wire car_carlock;
  input wire car_track;
  input wire car_slip;
  input wire car_fb_vld;
  input wire [MCD_CH_W-1:0] car_fb_ch;
  input wire [MCD_FB_SYM_W-1:0] car_fb_sym;
  input wire [MCD_SW-1:0] car_fb_err_i;
  input wire [MCD_SW-1:0] car_fb_err_q;
  input wire car_fb_track;
  input wire car_est_vld;
  input wire [MCD_CFREQ_W-1:0] car_est_freq;
  input wire car_est_acq;

  wire [MCD_CH_W-1:0] chk_ch = eq_hdr[MCD_HDR_CH_LSB+:MCD_CH_W];
  wire [MCD_EPOCH_W-1:0] chk_epoch = eq_hdr[MCD_HDR_EPOCH_LSB+:MCD_EPOCH_W];

  // cycles since reset, so that deep $past terms see only reset-clean history
  reg [3:0] chk_age;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_age <= 4'd0;
    end else if (chk_age != 4'd15) begin
      chk_age <= chk_age + 4'd1;
    end
  end
  wire chk_warm = chk_age > CAR_FB_LATENCY[3:0];

  // cycles since the last on-time item per channel, saturating
  reg [3:0] chk_gap[0:N-1];
  integer n;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (n = 0; n < N; n = n + 1) begin
        chk_gap[n] <= 4'd15;
      end
    end else begin
      for (n = 0; n < N; n = n + 1) begin
        if (car_ontime_s0 && (32'(chk_ch) == n)) begin
          chk_gap[n] <= 4'd1;
        end else if (chk_gap[n] != 4'd15) begin
          chk_gap[n] <= chk_gap[n] + 4'd1;
        end
      end
    end
  end

  // lane item rules
  assert property (@(posedge clk) disable iff (!rst_n) eq_vld |-> 32'(chk_ch) < N)
  else $error("mcd_car: channel out of range");

  assert property (@(posedge clk) disable iff (!rst_n)
      eq_vld && !eq_hdr[MCD_HDR_TOK] |-> chk_epoch == car_act_epoch_q[chk_ch*MCD_EPOCH_W+:MCD_EPOCH_W])
  else $error("mcd_car: item epoch differs from the active epoch of its channel");

  assert property (@(posedge clk) disable iff (!rst_n) eq_vld && $past(
      eq_vld
  ) |-> chk_ch != $past(
      chk_ch
  ))
  else $error("mcd_car: one channel in consecutive cycles");

  // a flushing item may follow the last on-time item of its channel by 2 cycles,
  // because it discards every context word it reads and its writes come last
  assert property (@(posedge clk) disable iff (!rst_n)
      car_ontime_s0 && !car_eff_flush_s0 |-> 32'(chk_gap[chk_ch[CHK_AW-1:0]]) >= MCD_MIN_SPACING)
  else $error("mcd_car: on-time items of one channel closer than the loop");

  // loop and status reads meet the last write of the channel
  reg [CAR_LOOP_WRITE_CYCLE-1:0] chk_loop_vld;
  reg [CHK_AW-1:0] chk_loop_ch[1:CAR_LOOP_WRITE_CYCLE];
  reg [3:0] chk_st_vld;
  reg [CHK_AW-1:0] chk_st_ch[6:9];
  integer k;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_loop_vld <= '0;
    else chk_loop_vld <= {chk_loop_vld[CAR_LOOP_WRITE_CYCLE-2:0], car_ontime_s0};
  end
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_st_vld <= '0;
    else chk_st_vld <= {chk_st_vld[2:0], car_st_re_s5};
  end
  always @(posedge clk) begin
    chk_loop_ch[1] <= chk_ch[CHK_AW-1:0];
    for (k = 2; k <= CAR_LOOP_WRITE_CYCLE; k = k + 1) chk_loop_ch[k] <= chk_loop_ch[k-1];
    chk_st_ch[6] <= car_st_raddr_s5;
    for (k = 7; k <= 9; k = k + 1) chk_st_ch[k] <= chk_st_ch[k-1];
  end
  reg chk_loop_pending;
  reg chk_st_pending;
  always @(*) begin
    chk_loop_pending = 1'b0;
    for (k = 1; k <= CAR_LOOP_WRITE_CYCLE; k = k + 1) begin
      if (chk_loop_vld[k-1] && chk_loop_ch[k] == chk_ch[CHK_AW-1:0]) chk_loop_pending = 1'b1;
    end
    chk_st_pending = 1'b0;
    for (k = 6; k <= 9; k = k + 1) begin
      if (chk_st_vld[k-6] && chk_st_ch[k] == car_st_raddr_s5) chk_st_pending = 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      chk_warm && car_ontime_s0 && !car_eff_flush_s0 |-> !chk_loop_pending)
  else $error("mcd_car: loop context read before the last update of the channel");

  assert property (@(posedge clk) disable iff (!rst_n)
      chk_warm && car_st_re_s5 && !car_flush_s5 |-> !chk_st_pending)
  else $error("mcd_car: status context read before the last update of the channel");

  // every entry of the history matches exactly one rotation
  wire [7:0] chk_count_sum = 8'(car_count_wdata_s9[0+:5]) + 8'(car_count_wdata_s9[5+:5]) +
      8'(car_count_wdata_s9[10+:5]) + 8'(car_count_wdata_s9[15+:5]) +
      8'(car_count_wdata_s9[20+:5]) + 8'(car_count_wdata_s9[25+:5]) +
      8'(car_count_wdata_s9[30+:5]) + 8'(car_count_wdata_s9[35+:5]);

  assert property (@(posedge clk) disable iff (!rst_n) car_st_we_s9 |-> chk_count_sum == 8'd31)
  else $error("mcd_car: correlator counts of the next symbol do not cover 31 entries");

  // the largest count is written with the lowest rotation that holds it
  wire [CAR_INDEX_W-1:0] chk_best_rot = car_best_wdata_s9[0+:CAR_INDEX_W];
  wire [CAR_SYNC_CNT_W-1:0] chk_best_count = car_best_wdata_s9[CAR_INDEX_W+:CAR_SYNC_CNT_W];
  reg chk_best_ok;
  integer r;
  always @(*) begin
    chk_best_ok = car_count_wdata_s9[chk_best_rot*CAR_SYNC_CNT_W+:CAR_SYNC_CNT_W] == chk_best_count;
    for (r = 0; r < (1 << CAR_INDEX_W); r = r + 1) begin
      if (car_count_wdata_s9[r*CAR_SYNC_CNT_W+:CAR_SYNC_CNT_W] > chk_best_count) chk_best_ok = 1'b0;
      if (r < chk_best_rot && car_count_wdata_s9[r*CAR_SYNC_CNT_W+:CAR_SYNC_CNT_W] == chk_best_count) begin
        chk_best_ok = 1'b0;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) car_st_we_s9 |-> chk_best_ok)
  else $error("mcd_car: largest correlator count or its rotation written wrong");

  // the lock with the word never stands without the carrier lock
  assert property (@(posedge clk) disable iff (!rst_n) car_vld && car_lock |-> car_carlock)
  else $error("mcd_car: lock without carrier lock");

  // every status read is written back 4 cycles later to its own channel, so
  // writes land in read order and those of a flushing item come last
  assert property (@(posedge clk) disable iff (!rst_n) chk_warm |-> car_st_we_s9 == chk_st_vld[3])
  else $error("mcd_car: status write not 4 cycles after its read");

  assert property (@(posedge clk) disable iff (!rst_n)
      chk_warm && car_st_we_s9 |-> car_st_waddr_s9 == chk_st_ch[9])
  else $error("mcd_car: status write to another channel than its read");

  // the loop closes in 8 cycles because the update is written 7 cycles after the
  // read and the next read of the channel comes at least 8 cycles after the last
  assert property (@(posedge clk) disable iff (!rst_n) chk_warm |-> car_loop_we_s7 == $past(
      car_ontime_s0, CAR_LOOP_WRITE_CYCLE
  ))
  else $error("mcd_car: loop update not written in cycle 7");

  assert property (@(posedge clk) disable iff (!rst_n)
      chk_warm && car_loop_we_s7 |-> car_loop_waddr_s7 == $past(
      car_idx_s0, CAR_LOOP_WRITE_CYCLE
  ))
  else $error("mcd_car: loop update written to the wrong channel");

  assert property (@(posedge clk) disable iff (!rst_n) CAR_LOOP_WRITE_CYCLE + 1 <= MCD_MIN_SPACING)
  else $error("mcd_car: loop longer than the symbol spacing");

  // fixed latencies
  assert property (@(posedge clk) disable iff (!rst_n) chk_warm |-> car_vld == $past(
      car_ontime_s0, CAR_LATENCY
  ))
  else $error("mcd_car: output latency");

  assert property (@(posedge clk) disable iff (!rst_n) chk_warm |-> car_fb_vld == $past(
      car_ontime_s0, CAR_FB_LATENCY
  ))
  else $error("mcd_car: feedback latency");

  assert property (@(posedge clk) disable iff (!rst_n) chk_warm && car_est_vld |-> $past(
      car_ontime_s0, CAR_LATENCY
  ))
  else $error("mcd_car: estimate latency");

  assert property (@(posedge clk) disable iff (!rst_n) car_est_vld |-> car_vld)
  else $error("mcd_car: estimate without its symbol");

  // window sums within their window lengths
  assert property (@(posedge clk) disable iff (!rst_n) car_st_we_s9 |-> ($signed(
      car_st_long_c_s9
  ) <= 256) && ($signed(
      car_st_long_c_s9
  ) >= -256) && ($signed(
      car_st_long_s_s9
  ) <= 256) && ($signed(
      car_st_long_s_s9
  ) >= -256))
  else $error("mcd_car: long window sum out of range");

  assert property (@(posedge clk) disable iff (!rst_n) car_st_we_s9 |-> ($signed(
      car_sy_short_c_s9
  ) <= 64) && ($signed(
      car_sy_short_c_s9
  ) >= -64) && ($signed(
      car_sy_short_s_s9
  ) <= 64) && ($signed(
      car_sy_short_s_s9
  ) >= -64))
  else $error("mcd_car: short window sum out of range");

  // known outputs
  assert property (@(posedge clk) disable iff (!rst_n) car_vld |-> !$isunknown(
      {car_hdr, car_i, car_q, car_lock, car_carlock, car_track, car_slip}
  ))
  else $error("mcd_car: unknown output");

  assert property (@(posedge clk) disable iff (!rst_n) car_fb_vld |-> !$isunknown(
      {car_fb_ch, car_fb_sym, car_fb_err_i, car_fb_err_q, car_fb_track}
  ))
  else $error("mcd_car: unknown feedback");

  assert property (@(posedge clk) disable iff (!rst_n) car_est_vld |-> !$isunknown(
      {car_est_freq, car_est_acq}
  ))
  else $error("mcd_car: unknown estimate");

  assert property (@(posedge clk) disable iff (!rst_n) car_vld |-> car_hdr[MCD_HDR_ONTIME])
  else $error("mcd_car: output item without ontime");

  // minimum spacing and absorbed tokens reached
  cover property (@(posedge clk) disable iff (!rst_n)
      car_ontime_s0 && chk_gap[chk_ch[CHK_AW-1:0]] == 4'd8);

  cover property (@(posedge clk) disable iff (!rst_n)
      eq_vld && eq_hdr[MCD_HDR_TOK] && !eq_hdr[MCD_HDR_ONTIME]);

  cover property (@(posedge clk) disable iff (!rst_n)
      eq_vld && eq_hdr[MCD_HDR_FLUSH] && !eq_hdr[MCD_HDR_ONTIME]);

  // design review cases
  c_flush_short :
  cover property (@(posedge clk) disable iff (!rst_n)
      car_ontime_s0 && car_eff_flush_s0 && 32'(chk_gap[chk_ch[CHK_AW-1:0]]) < MCD_MIN_SPACING);

  reg [N-1:0] cov_lock_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cov_lock_q <= {N{1'b0}};
    end else if (car_vld) begin
      cov_lock_q[car_hdr[MCD_HDR_CH_LSB+:CHK_AW]] <= car_lock;
    end
  end

  c_lock_lost :
  cover property (@(posedge clk) disable iff (!rst_n)
      car_vld && !car_lock && !car_hdr[MCD_HDR_FLUSH] && cov_lock_q[car_hdr[MCD_HDR_CH_LSB+:CHK_AW]]);

  c_slip_locked :
  cover property (@(posedge clk) disable iff (!rst_n) car_vld && car_slip && car_lock);

  // correlator and frame flywheel
  c_sync_previous :
  cover property (@(posedge clk) disable iff (!rst_n)
      car_vld_s7 && car_find_s7 && !car_frame_on_s7 && !car_establish_s7 && car_word_s7);

  c_sync_establish_locked :
  cover property (@(posedge clk) disable iff (!rst_n)
      car_vld_s7 && car_establish_s7 && car_lock_s7 && car_word_s7);

  c_sync_flywheel_slip :
  cover property (@(posedge clk) disable iff (!rst_n)
      car_vld_s7 && car_sync_slip_s7 && car_expect_s7);

  c_sync_seen_turn :
  cover property (@(posedge clk) disable iff (!rst_n)
      car_vld_s7 && car_expect_s7 && car_seen_s7 && car_sync_turn_s7);

  c_sync_frame_lost :
  cover property (@(posedge clk) disable iff (!rst_n) car_vld_s7 && car_frame_lose_s7 && car_lock_s7);

  c_sync_tentative_dropped :
  cover property (@(posedge clk) disable iff (!rst_n)
      car_vld_s7 && car_frame_lose_s7 && !car_word_s7);

  c_sync_trusted :
  cover property (@(posedge clk) disable iff (!rst_n) car_vld_s7 && car_hit_s7 && !car_word_s7);

  c_sync_period_kept :
  cover property (@(posedge clk) disable iff (!rst_n)
      car_vld_s7 && car_establish_s7 && car_word_s7 && car_at_period_s7);

  c_sync_period_new :
  cover property (@(posedge clk) disable iff (!rst_n)
      car_vld_s7 && car_establish_s7 && car_word_s7 && !car_at_period_s7);

  assert property (@(posedge clk) disable iff (!rst_n)
      car_vld_s7 && car_sync_turn_s7 |-> car_find_s7 && car_rot_s7 != 3'd0)
  else $error("mcd_car: correlator turn without a find under a nonzero rotation");

  assert property (@(posedge clk) disable iff (!rst_n)
      car_vld_s7 && car_sync_turn_s7 |-> car_expect_s7 ||
      (car_establish_s7 && car_word_s7 && car_at_period_s7))
  else $error("mcd_car: correlator turn off the expected window and off the trusted period");

  assert property (@(posedge clk) disable iff (!rst_n)
      car_vld_s7 && car_frame_on_s7 && car_find_s7 |-> car_expect_s7)
  else $error("mcd_car: find in frame lock off the expected window");

  assert property (@(posedge clk) disable iff (!rst_n)
      car_vld_s7 && car_establish_s7 |-> !car_frame_on_s7 && !car_rise_s7)
  else $error("mcd_car: frame lock established in frame lock or on the rising symbol");

  assert property (@(posedge clk) disable iff (!rst_n)
      car_vld_s7 && car_sync_slip_s7 |-> car_sync_turn_s7 && car_lock_s7 && car_word_s7 &&
      !car_seen_s7)
  else $error("mcd_car: correlator slip without a turn under LOCK or after a counted slip");

  // With the word on, LOCK rises only on the symbol after the first hit of a
  // frame lock. The flag of each symbol reaches the output stage 3 cycles
  // after cycle 7.
  reg [  2:0] chk_hit_pipe;
  reg [  2:0] chk_en_pipe;
  reg [N-1:0] chk_hit_last;
  reg [N-1:0] chk_lock_last;
  always @(posedge clk) begin
    chk_hit_pipe <= {chk_hit_pipe[1:0], car_hit_s7};
    chk_en_pipe  <= {chk_en_pipe[1:0], car_sync_en_s7};
  end
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_hit_last  <= {N{1'b0}};
      chk_lock_last <= {N{1'b0}};
    end else if (car_vld) begin
      chk_hit_last[car_hdr[MCD_HDR_CH_LSB+:CHK_AW]]  <= chk_hit_pipe[2];
      chk_lock_last[car_hdr[MCD_HDR_CH_LSB+:CHK_AW]] <= car_lock;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      chk_warm && car_vld && car_lock && chk_en_pipe[2] &&
      !chk_lock_last[car_hdr[MCD_HDR_CH_LSB+:CHK_AW]] |->
      chk_hit_last[car_hdr[MCD_HDR_CH_LSB+:CHK_AW]])
  else $error("mcd_car: LOCK rose with the word on without a hit of the frame lock");

  // frame lock needs a period of 32 or more and meets a full window
  assert property (@(posedge clk) disable iff (!rst_n)
      car_vld_s7 && car_frame_lock_s7 |-> car_period_s7 >= CAR_FRAME_W'(32))
  else $error("mcd_car: frame lock with a period below 32");

  assert property (@(posedge clk) disable iff (!rst_n)
      car_vld_s7 && car_expect_s7 |-> car_run_s7 && car_sync_en_s7 && car_fill_s7 == 5'd31)
  else $error("mcd_car: expected window not full");

  // symbols since the last find per channel, saturating at 31
  reg [4:0] chk_since_find[0:N-1];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (n = 0; n < N; n = n + 1) chk_since_find[n] <= 5'd31;
    end else if (car_vld_s7) begin
      chk_since_find[car_loop_waddr_s7] <= car_find_s7 ? 5'd0 :
          (chk_since_find[car_loop_waddr_s7] == 5'd31) ? 5'd31 :
          chk_since_find[car_loop_waddr_s7] + 5'd1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      car_vld_s7 && car_find_s7 |-> chk_since_find[car_loop_waddr_s7] == 5'd31)
  else $error("mcd_car: two finds less than 32 symbols apart");

  // the held loop writes phase 0 and F = 0
  assert property (@(posedge clk) disable iff (!rst_n)
      car_loop_we_s7 && !car_run_s7 |-> car_loop_state_s7 == '0)
  else $error("mcd_car: held loop written with a nonzero phase or frequency");

  // restart writes the cleared acquisition, lock, gear, frame and slip state
  wire chk_restart_clear = car_st_wdata_s9[CAR_ST_COUNT_LSB+:CAR_COUNT_W] == '0 &&
      !car_st_wdata_s9[CAR_ST_RUN] && !car_st_wdata_s9[CAR_ST_LOCK] &&
      !car_st_wdata_s9[CAR_ST_AGREE] && car_st_wdata_s9[CAR_ST_MISS_LSB+:CAR_MISS_W] == '0 &&
      !car_st_wdata_s9[CAR_ST_TRACK] &&
      car_st_wdata_s9[CAR_ST_CODE_LSB+:CAR_CODE_W] == car_acq_s9 &&
      car_st_wdata_s9[CAR_ST_FREF_LSB+:CAR_PHASE_W] == '0 && !car_st_wdata_s9[CAR_ST_VALID] &&
      car_st_wdata_s9[CAR_ST_LONG_C_LSB+:CAR_LONG_W] == '0 &&
      car_st_wdata_s9[CAR_ST_LONG_S_LSB+:CAR_LONG_W] == '0 && !car_st_wdata_s9[CAR_ST_COH] &&
      car_st_wdata_s9[CAR_ST_LOW_LSB+:CAR_LOW_W] == '0 && !car_st_wdata_s9[CAR_ST_WORD] &&
      !car_frame_lock_w_s9 && !car_st_wdata_s9[CAR_ST_PREV_VALID] &&
      car_st_wdata_s9[CAR_ST_FILL_LSB+:CAR_FILL_W] == '0 && !car_st_wdata_s9[CAR_ST_SEEN] &&
      car_note_w_s9 == '0 && !car_st_wdata_s9[CAR_ST_REJECT] &&
      !car_st_wdata_s9[CAR_ST_INCOH];

  assert property (@(posedge clk) disable iff (!rst_n)
      car_st_we_s9 && car_restart_s9 |-> chk_restart_clear)
  else $error("mcd_car: restart left state uncleared");

  // an acquisition with a returned estimate never runs its loop
  assert property (@(posedge clk) disable iff (!rst_n)
      car_st_we_s9 && car_st_wdata_s9[CAR_ST_REJECT] |->
      !car_st_wdata_s9[CAR_ST_RUN] && !car_st_wdata_s9[CAR_ST_LOCK])
  else $error("mcd_car: loop run or carrier lock after a returned estimate");

  // the carrier lock falls only on a restart
  assert property (@(posedge clk) disable iff (!rst_n)
      car_st_we_s9 && car_lock_s9 && !car_st_wdata_s9[CAR_ST_LOCK] |-> car_restart_s9)
  else $error("mcd_car: carrier lock cleared without a restart");

  // seen and owed notes, from the cycle 7 view of the same symbol
  reg [1:0] chk_seen_pipe;
  reg [1:0] chk_turn_pipe;
  reg [1:0] chk_word_pipe;
  reg [1:0] chk_hit0_pipe;
  reg [1:0] chk_up_pipe;
  reg [1:0] chk_down_pipe;
  reg [CAR_NOTE_W-1:0] chk_note_pipe[0:1];
  wire [CAR_INDEX_W-1:0] chk_half_s7 = (car_mod_s7 == MCD_MOD_BPSK) ? 3'd1 :
      (car_mod_s7 == MCD_MOD_QPSK) ? 3'd2 : 3'd4;
  always @(posedge clk) begin
    chk_seen_pipe <= {chk_seen_pipe[0], car_seen_s7};
    chk_turn_pipe <= {chk_turn_pipe[0], car_sync_turn_s7};
    chk_word_pipe <= {chk_word_pipe[0], car_sync_slip_s7};
    chk_hit0_pipe <= {chk_hit0_pipe[0], car_hit_s7 && car_rot_s7 == 3'd0};
    chk_up_pipe <= {chk_up_pipe[0], car_rot_s7 <= chk_half_s7};
    chk_down_pipe <= {chk_down_pipe[0], car_rot_s7 >= chk_half_s7};
    chk_note_pipe[0] <= car_note_s7;
    chk_note_pipe[1] <= chk_note_pipe[0];
  end

  wire chk_seen = chk_seen_pipe[1];
  wire chk_turn = chk_turn_pipe[1];
  wire chk_word = chk_word_pipe[1];
  wire chk_hit0 = chk_hit0_pipe[1];
  wire [CAR_NOTE_W-1:0] chk_note = chk_note_pipe[1];
  wire chk_aged = chk_note[CAR_NOTE_AGED];
  wire [CAR_OWED_W-1:0] chk_owed = chk_note[CAR_NOTE_OWED_LSB+:CAR_OWED_W];
  wire chk_owned = car_det_s9 && chk_owed != '0 &&
      (car_det_down_s9 ? chk_note[CAR_NOTE_DOWN] : chk_note[CAR_NOTE_UP]);
  wire chk_counted = car_det_s9 && !chk_owned;
  wire chk_det_first = chk_counted && !chk_word;
  wire chk_word_first = chk_word && !chk_counted;

  wire chk_seen_exp = !car_restart_s9 &&
      (chk_det_first || (!chk_turn && chk_seen && !(chk_hit0 && chk_aged)));
  wire chk_aged_exp = !car_restart_s9 && !chk_det_first && !chk_turn &&
      ((chk_hit0 && chk_seen) ? !chk_aged : chk_aged);
  wire [CAR_OWED_W-1:0] chk_owed_exp = (car_restart_s9 || (chk_word && chk_counted) ||
      (!chk_word && chk_owned)) ? '0 : chk_word ? CAR_OWED_W'(CAR_OWED_WINDOWS) :
      (car_short_close_s9 && chk_owed != '0) ? chk_owed - 1'b1 : chk_owed;
  wire chk_up_exp = chk_owed_exp != '0 && (chk_word_first ? chk_up_pipe[1] : chk_note[CAR_NOTE_UP]);
  wire chk_down_exp = chk_owed_exp != '0 &&
      (chk_word_first ? chk_down_pipe[1] : chk_note[CAR_NOTE_DOWN]);

  assert property (@(posedge clk) disable iff (!rst_n)
      chk_warm && car_st_we_s9 |-> car_st_wdata_s9[CAR_ST_SEEN] == chk_seen_exp &&
      car_note_w_s9[CAR_NOTE_AGED] == chk_aged_exp)
  else $error("mcd_car: seen flag written off its rule");

  assert property (@(posedge clk) disable iff (!rst_n)
      chk_warm && car_st_we_s9 |-> car_note_w_s9[CAR_NOTE_OWED_LSB+:CAR_OWED_W] == chk_owed_exp &&
      car_note_w_s9[CAR_NOTE_UP] == chk_up_exp && car_note_w_s9[CAR_NOTE_DOWN] == chk_down_exp)
  else $error("mcd_car: owed note written off its rule");

  assert property (@(posedge clk) disable iff (!rst_n) chk_warm && car_vld |-> car_slip == $past(
      chk_counted || chk_word
  ))
  else $error("mcd_car: slip flag off the detector and correlator counts");

  // with the word on, LOCK is clear on the rising symbol of the carrier lock
  reg [N-1:0] chk_carlock_last;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_carlock_last <= {N{1'b0}};
    else if (car_vld) chk_carlock_last[car_hdr[MCD_HDR_CH_LSB+:CHK_AW]] <= car_carlock;
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      chk_warm && car_vld && car_carlock && chk_en_pipe[2] &&
      !chk_carlock_last[car_hdr[MCD_HDR_CH_LSB+:CHK_AW]] |-> !car_lock)
  else $error("mcd_car: LOCK set on the rising symbol of the carrier lock");

  // rising symbol of the carrier lock, formed in cycle 7 from C before the symbol
  // and its hit, against the flags written in cycle 9 from C after it
  assert property (@(posedge clk) disable iff (!rst_n) car_vld_s7 && car_coh_s7 |-> car_track_s7)
  else $error("mcd_car: coherent flag without the tracking flag");

  assert property (@(posedge clk) disable iff (!rst_n)
      car_vld_s7 && car_rise_s7 |-> car_run_s7 && !car_lock_s7)
  else $error("mcd_car: rising symbol while the carrier lock is set or the loop is held");

  assert property (@(posedge clk) disable iff (!rst_n) $past(
      car_vld_s7 && car_rise_s7, 2
  ) |-> car_st_flags_s9 == 4'b1111)
  else $error("mcd_car: rising symbol without coherent, tracking, agree and carrier lock written");

  c_sync_forgotten :
  cover property (@(posedge clk) disable iff (!rst_n) car_vld_s7 && car_rise_s7 && car_word_s7);

endmodule

bind mcd_car mcd_car_chk #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_car_chk (
    .clk(clk),
    .rst_n(rst_n),
    .eq_vld(eq_vld),
    .eq_hdr(eq_hdr),
    .car_act_epoch_q(car_act_epoch_q),
    .car_ontime_s0(car_ontime_s0),
    .car_eff_flush_s0(car_eff_flush_s0),
    .car_st_re_s5(car_vld_s5),
    .car_st_raddr_s5(car_hdr_s5[MCD_HDR_CH_LSB+:((NUM_CHANNELS>1)?$clog2(NUM_CHANNELS) : 1)]),
    .car_flush_s5(car_hdr_s5[MCD_HDR_FLUSH]),
    .car_count_wdata_s9(car_count_wdata_s9),
    .car_best_wdata_s9(car_best_wdata_s9),
    .car_vld_s7(car_vld_s7),
    .car_find_s7(car_find_s7),
    .car_rot_s7(car_rot_s7),
    .car_word_s7(car_word_s7),
    .car_seen_s7(car_seen_s7),
    .car_sync_turn_s7(car_sync_turn_s7),
    .car_sync_slip_s7(car_sync_slip_s7),
    .car_establish_s7(u_sync.sync_establish_s7),
    .car_hit_s7(car_hit_s7),
    .car_at_period_s7(u_sync.sync_dist_s7 == u_sync.sync_period_s7),
    .car_frame_on_s7(u_sync.sync_frame_on_s7),
    .car_expect_s7(u_sync.sync_expect_s7),
    .car_frame_lose_s7(u_sync.sync_lose_s7),
    .car_sync_en_s7(car_sync_en_s7),
    .car_rise_s7(car_rise_s7),
    .car_run_s7(car_run_s7),
    .car_lock_s7(car_lock_s7),
    .car_track_s7(car_track_s7),
    .car_coh_s7(car_coh_s7),
    .car_fill_s7(car_fill_s7),
    .car_mod_s7(car_mod_s7),
    .car_note_s7(car_note_s7),
    .car_frame_lock_s7(u_sync.sync_frame_lock_s7),
    .car_period_s7(u_sync.sync_period_s7),
    .car_loop_state_s7(car_loop_wdata_s7[CAR_PHASE_W+CAR_FREQ_W-1:0]),
    .car_restart_s9(u_lock.car_restart_s9),
    .car_lock_s9(u_lock.car_lock_s9),
    .car_acq_s9(u_lock.car_acq_s9),
    .car_det_s9(u_lock.car_slip_new_s9),
    .car_det_down_s9(u_lock.car_run_sign_new_s9),
    .car_short_close_s9(u_lock.car_short_close_s9),
    .car_st_wdata_s9(car_st_wdata_s9),
    .car_note_w_s9(car_sy_wdata_s9[CAR_SY_NOTE_LSB+:CAR_NOTE_W]),
    .car_frame_lock_w_s9(car_frame_wdata_s9[CAR_FR_LOCK]),
    .car_st_flags_s9({
      car_st_wdata_s9[CAR_ST_COH],
      car_st_wdata_s9[CAR_ST_TRACK],
      car_st_wdata_s9[CAR_ST_AGREE],
      car_st_wdata_s9[CAR_ST_LOCK]
    }),
    .car_st_waddr_s9(car_st_waddr_s9),
    .car_loop_we_s7(car_loop_we_s7),
    .car_idx_s0(car_idx_s0),
    .car_loop_waddr_s7(car_loop_waddr_s7),
    .car_st_we_s9(car_st_we_s9),
    .car_st_long_c_s9(car_st_wdata_s9[CAR_ST_LONG_C_LSB+:CAR_LONG_W]),
    .car_st_long_s_s9(car_st_wdata_s9[CAR_ST_LONG_S_LSB+:CAR_LONG_W]),
    .car_sy_short_c_s9(car_sy_wdata_s9[CAR_SY_SHORT_C_LSB+:CAR_SHORT_W]),
    .car_sy_short_s_s9(car_sy_wdata_s9[CAR_SY_SHORT_S_LSB+:CAR_SHORT_W]),
    .car_vld(car_vld),
    .car_hdr(car_hdr),
    .car_i(car_i),
    .car_q(car_q),
    .car_lock(car_lock),
    .car_carlock(car_carlock),
    .car_track(car_track),
    .car_slip(car_slip),
    .car_fb_vld(car_fb_vld),
    .car_fb_ch(car_fb_ch),
    .car_fb_sym(car_fb_sym),
    .car_fb_err_i(car_fb_err_i),
    .car_fb_err_q(car_fb_err_q),
    .car_fb_track(car_fb_track),
    .car_est_vld(car_est_vld),
    .car_est_freq(car_est_freq),
    .car_est_acq(car_est_acq)
);
