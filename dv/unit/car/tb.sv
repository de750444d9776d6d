`timescale 1ns / 1ps

module tb;

  localparam int N = `MCD_NUM_CHANNELS;
  localparam int LATENCY = 10;
  localparam int FB_LATENCY = 10;
  localparam int EST_LATENCY = 10;
  localparam int EST_DELAY = 8;
  localparam int SPACING = 8;
  localparam int HDR_TOK = 0;
  localparam int HDR_FLUSH = 1;
  localparam int HDR_RESTART = 2;
  localparam int HDR_ONTIME = 3;
  localparam int SYNC_WORD = 32'h1ACF_FC1D;

  import "DPI-C" function void car_model_reset();
  import "DPI-C" function int car_model_item(
    input  int hdr,
    input  int xi,
    input  int xq,
    input  int mfi,
    input  int mfq,
    input  int mod,
    input  int loop,
    input  int sync,
    input  int sync_en,
    input  int sync_t,
    input  int fstep,
    input  int hb,
    input  int sps,
    output int out_hdr,
    output int out_i,
    output int out_q,
    output int out_lock,
    output int out_carlock,
    output int out_track,
    output int out_slip,
    output int fb_sym,
    output int fb_err_i,
    output int fb_err_q,
    output int fb_track,
    output int fb_rcnt,
    output int est_vld,
    output int est_freq,
    output int est_acq
  );
  import "DPI-C" function void gen_seed(input int seed);
  import "DPI-C" function int gen_rand(input int bound);
  import "DPI-C" function void gen_config(
    input int  ch,
    input int  mod,
    input real esn0_db,
    input real phase_deg,
    input real freq_cps
  );
  import "DPI-C" function void gen_set_esn0(
    input int  ch,
    input real esn0_db
  );
  import "DPI-C" function void gen_set_agc(input int ch);
  import "DPI-C" function void gen_set_sync(
    input int ch,
    input int word,
    input int period
  );
  import "DPI-C" function void gen_phase_step(
    input int  ch,
    input real deg
  );
  import "DPI-C" function void gen_freq_step(
    input int  ch,
    input real dcps
  );
  import "DPI-C" function void gen_flush(input int ch);
  import "DPI-C" function void gen_set_mod(
    input int ch,
    input int mod
  );
  import "DPI-C" function void gen_add_word(
    input int ch,
    input int word
  );
  import "DPI-C" function void gen_item(
    input  int ch,
    input  int ontime,
    output int xi,
    output int xq
  );
  import "DPI-C" function void gen_check(
    input int ch,
    input int yi,
    input int yq,
    input int measure,
    input int flush
  );
  import "DPI-C" function real gen_rms_deg(input int ch);
  import "DPI-C" function int gen_wrong(input int ch);
  import "DPI-C" function int gen_measured(input int ch);
  import "DPI-C" function int gen_ambiguity(input int ch);
  import "DPI-C" function int gen_frame(input int ch);
  import "DPI-C" function int gen_last_amb(input int ch);
  import "DPI-C" function int gen_last_pos(input int ch);
  import "DPI-C" function void gen_track_jumps(input int ch);
  import "DPI-C" function int gen_jumps(input int ch);
  import "DPI-C" function int gen_word(input int ch);
  import "DPI-C" function void gen_set_sync_shift(
    input int ch,
    input int shift
  );
  import "DPI-C" function void gen_set_lead(
    input int ch,
    input int rot
  );
  import "DPI-C" function void gen_set_stray(
    input int ch,
    input int at,
    input int rot
  );
  import "DPI-C" function void gen_set_skew(
    input int  ch,
    input int  at,
    input real small_deg,
    input real large_deg
  );
  import "DPI-C" function void gen_set_gap(
    input int ch,
    input int span,
    input int from,
    input int to
  );

  reg clk = 1'b0;
  reg rst_n = 1'b1;
  always #1.25 clk = ~clk;

  // dut
  reg eq_vld;
  reg [12:0] eq_hdr;
  reg [17:0] eq_i;
  reg [17:0] eq_q;
  reg [17:0] eq_mf_i;
  reg [17:0] eq_mf_q;
  reg [N*2-1:0] ctl_mod;
  reg [N*32-1:0] ctl_loop;
  reg [N*32-1:0] ctl_sync;
  reg [N-1:0] ctl_sync_en;
  reg [N*6-1:0] ctl_sync_t;
  reg [N*32-1:0] ctl_mf_fstep;
  reg [N*3-1:0] ctl_hb;
  reg [N*20-1:0] ctl_sps;
  wire car_vld;
  wire [12:0] car_hdr;
  wire [17:0] car_i;
  wire [17:0] car_q;
  wire car_lock;
  wire car_carlock;
  wire car_track;
  wire car_slip;
  wire car_fb_vld;
  wire [4:0] car_fb_ch;
  wire [7:0] car_fb_sym;
  wire [17:0] car_fb_err_i;
  wire [17:0] car_fb_err_q;
  wire car_fb_track;
  wire [1:0] car_fb_rcnt;
  wire car_est_vld;
  wire [4:0] car_est_ch;
  wire [1:0] car_est_rcnt;
  wire [7:0] car_est_sym;
  wire [31:0] car_est_freq;
  wire car_est_acq;

  mcd_car #(
      .NUM_CHANNELS(N)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .eq_vld(eq_vld),
      .eq_hdr(eq_hdr),
      .eq_i(eq_i),
      .eq_q(eq_q),
      .eq_mf_i(eq_mf_i),
      .eq_mf_q(eq_mf_q),
      .ctl_mod(ctl_mod),
      .ctl_loop(ctl_loop),
      .ctl_sync(ctl_sync),
      .ctl_sync_en(ctl_sync_en),
      .ctl_sync_t(ctl_sync_t),
      .ctl_mf_fstep(ctl_mf_fstep),
      .ctl_hb(ctl_hb),
      .ctl_sps(ctl_sps),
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
      .car_fb_rcnt(car_fb_rcnt),
      .car_est_vld(car_est_vld),
      .car_est_ch(car_est_ch),
      .car_est_rcnt(car_est_rcnt),
      .car_est_sym(car_est_sym),
      .car_est_freq(car_est_freq),
      .car_est_acq(car_est_acq)
  );

  // expected outputs
  typedef struct {
    longint due;
    int hdr;
    int i;
    int q;
    int lock;
    int carlock;
    int track;
    int slip;
  } out_t;
  typedef struct {
    longint due;
    int ch;
    int sym;
    int ei;
    int eq;
    int track;
    int rcnt;
    int xi;
    int xq;
  } fb_t;
  typedef struct {
    longint due;
    int ch;
    int rcnt;
    int sym;
    int freq;
    int acq;
  } est_t;
  out_t exp_out[$];
  fb_t exp_fb[$];
  est_t exp_est[$];

  // test state
  string test;
  int seed;
  longint cyc;
  longint max_cycles;
  int compared;
  int fb_compared;
  int est_compared;
  int prev_ch;
  bit active[N];
  bit next_ontime[N];
  longint last_on[N];
  longint last_item[N];
  int epoch[N];
  int rcnt[N];
  int sym_in[N];
  int issued[N];
  int sym_out[N];
  bit want_flush[N];
  bit want_restart[N];
  bit want_hitless[N];
  int hitless_at[N];
  int restart_at[N];
  int short_at[N];
  bit short_flush[N];
  int short_count;
  int phase_step_at[N];
  real phase_step_deg[N];
  int phase_step2_at[N];
  int ramp_at[N];
  real ramp_cps[N];
  int ramp_len;
  int measure_lo[2];
  int measure_hi[2];
  bit track_seen[N];
  bit track_lost[N];
  int run_symbols;
  real limit_deg;
  int wrong_limit;
  bit random_sched;
  bit random_events;
  bit expect_no_lock;
  bit expect_lock;
  bit expect_absolute;
  int expect_slips;
  int slips_at_least;
  bit expect_drop;
  int expect_estimates[N];
  longint reset_at;
  int noise_at;
  int track_at_noise[N];
  int track_late[N];
  // long windows of the coherent measure, aligned on the rise of car_track
  bit track_prev[N];
  bit gear_aligned[N];
  int gear_rise[N];
  int gear_sum_c[N];
  int gear_sum_s[N];
  int gear_low[N];
  int gear_drop[N];
  int gear_due[N];
  int noise_high[N];
  bit force_issue;
  int lost_out;
  int lost_fb;
  int lost_est;
  int lock_count[N];
  int lock_tail[N];
  int first_lock[N];
  int lock_by;
  int lock_by_word;
  int lock_exact;
  bit hold_lock;
  int lock_drops[N];
  // output symbols at which the rules turn a channel and count a slip
  int slip_expect[4];
  int slip_expect_count;
  int slip_sym[N][4];
  int first_carlock[N];
  // with the word on, lock waits for a find after the carrier lock, on unturned decisions
  bit carlock_prev[N];
  bit lock_prev[N];
  bit early_open[N];
  int early_agree[N];
  int early_total[N];
  // word checks: errors inside a word, words after lock, and the turns at word ends
  int word_errors[N];
  int noisy_words[N];
  int noisy_words_min;
  int agree_lock[N];
  int total_lock[N];
  real agree_min;
  bit check_seen;
  bit check_jumps;
  bit slip_seen[N];
  int end_amb[N];
  bit end_slip[N];
  int seen_turns[N];
  int slip_count[N];
  int slips_before_step[N];
  int est_count[N];
  // an estimate that returns the coarse word to zero restarts at its load symbol
  bit check_returned;
  int returned_count[N];
  int returned_due[N];
  int idle_pct;
  // the matched filter in front: pending estimate per channel
  bit pend_vld[N];
  int pend_sym[N];
  int pend_rcnt[N];
  int pend_word[N];

  task automatic fail(input string why);
    $display("TEST FAILED: %s", why);
    $fatal(1, "%s", why);
  endtask

  function automatic int mod_order(input int mod);
    return mod == 0 ? 2 : mod == 1 ? 4 : 8;
  endfunction

  function automatic int est_close(input int mod);
    return mod == 2 ? 2048 : 1536;
  endfunction

  // an active channel with its generator and committed set
  task automatic channel_on(input int c, input int mod, input real esn0, input real freq,
                            input logic [31:0] loop);
    active[c] = 1'b1;
    gen_config(c, mod, esn0, gen_rand(360), freq);
    ctl_mod[c*2+:2] = 2'(mod);
    ctl_loop[c*32+:32] = loop;
  endtask

  // the sync word on a channel with threshold t, sent every period symbols
  task automatic word_on(input int c, input int t, input int period);
    ctl_sync[c*32+:32] = SYNC_WORD;
    ctl_sync_en[c] = 1'b1;
    ctl_sync_t[c*6+:6] = 6'(t);
    gen_set_sync(c, SYNC_WORD, period);
  endtask

  // words ending on the long closes, whose carrier lock rises at symbol 3071
  task automatic word_at_closes(input int c, input int mod, input real esn0);
    channel_on(c, mod, esn0, 0.02 * ((c % 2) ? -1.0 : 1.0), 32'h0040_8684);
    word_on(c, 30, 256);
    gen_set_sync_shift(c, 48);
  endtask

  function automatic logic [31:0] random_loop();
    return {8'd0, 8'(16 + gen_rand(96)), 8'd0, 4'(7 + gen_rand(3)), 4'(4 + gen_rand(3))};
  endfunction

  // hb and SPS over the admitted range by channel and epoch, about a third with the droop
  // correction on. They draw nothing from the generator, so the other draws stay as they were.
  function automatic logic [22:0] spread_decim(input int c, input int e);
    return {3'((c + e) % 2), 20'(135301 + ((37 * c + 101 * e) * 1013) % 192380)};
  endfunction

  // channel set-up per test
  task automatic setup();
    int  mod;
    real esn0;
    real freq;
    for (int c = 0; c < N; c++) begin
      active[c] = 1'b0;
      next_ontime[c] = 1'b1;
      last_on[c] = -100;
      last_item[c] = -100;
      epoch[c] = 0;
      rcnt[c] = 0;
      sym_in[c] = 0;
      issued[c] = 0;
      sym_out[c] = 0;
      want_flush[c] = 1'b1;
      want_restart[c] = 1'b0;
      want_hitless[c] = 1'b0;
      hitless_at[c] = -1;
      restart_at[c] = -1;
      short_at[c] = -1;
      short_flush[c] = 1'b0;
      phase_step_at[c] = -1;
      phase_step_deg[c] = 0.0;
      ramp_at[c] = -1;
      ramp_cps[c] = 0.0;
      track_seen[c] = 1'b0;
      track_lost[c] = 1'b0;
      lock_count[c] = 0;
      lock_tail[c] = 0;
      first_lock[c] = -1;
      first_carlock[c] = -1;
      carlock_prev[c] = 1'b0;
      lock_prev[c] = 1'b0;
      early_open[c] = 1'b0;
      early_agree[c] = 0;
      early_total[c] = 0;
      word_errors[c] = 0;
      noisy_words[c] = 0;
      agree_lock[c] = 0;
      total_lock[c] = 0;
      lock_drops[c] = 0;
      phase_step2_at[c] = -1;
      slip_seen[c] = 1'b0;
      end_amb[c] = -1;
      end_slip[c] = 1'b0;
      seen_turns[c] = 0;
      slip_count[c] = 0;
      slips_before_step[c] = 0;
      est_count[c] = 0;
      returned_count[c] = 0;
      returned_due[c] = -1;
      expect_estimates[c] = -1;
      track_at_noise[c] = 0;
      track_late[c] = 0;
      track_prev[c] = 1'b0;
      gear_aligned[c] = 1'b0;
      gear_low[c] = 0;
      gear_drop[c] = -1;
      gear_due[c] = -1;
      noise_high[c] = 0;
      pend_vld[c] = 1'b0;
    end
    ramp_len = 0;
    limit_deg = 3.0;
    wrong_limit = 0;
    measure_lo[0] = -1;
    measure_hi[0] = -1;
    measure_lo[1] = -1;
    measure_hi[1] = -1;
    random_sched = 1'b1;
    random_events = 1'b0;
    expect_no_lock = 1'b0;
    expect_lock = 1'b0;
    lock_by = -1;
    lock_by_word = -1;
    lock_exact = -1;
    hold_lock = 1'b0;
    slip_expect_count = -1;
    noisy_words_min = -1;
    agree_min = -1.0;
    check_seen = 1'b0;
    check_jumps = 1'b0;
    expect_absolute = 1'b0;
    expect_slips = -1;
    slips_at_least = 0;
    expect_drop = 1'b0;
    check_returned = 1'b0;
    reset_at = -1;
    noise_at = -1;
    force_issue = 1'b0;
    idle_pct = 10;
    ctl_sync = '0;
    ctl_sync_en = '0;
    ctl_sync_t = {N{6'd32}};
    ctl_mf_fstep = '0;
    ctl_hb = {N{3'd1}};
    ctl_sps = {N{20'd262144}};

    if (test == "car_bitexact" || test == "car_reset" || test == "car_flush_short") begin
      if (test == "car_reset") reset_at = 15000 + gen_rand(10000);
      run_symbols = test == "car_reset" ? 3000 : 9000;
      for (int c = 0; c < N; c++) begin
        mod = gen_rand(3);
        esn0 = 8.0 + gen_rand(25);
        freq = (gen_rand(2001) - 1000) * 1.0e-4;
        active[c] = 1'b1;
        gen_config(c, mod, esn0, gen_rand(360), freq);
        ctl_mod[c*2+:2] = mod[1:0];
        ctl_loop[c*32+:32] = random_loop();
        ctl_mf_fstep[c*32+:32] = 32'(gen_rand(42949673) - 21474836);
        {ctl_hb[c*3+:3], ctl_sps[c*20+:20]} = spread_decim(c, 0);
        ctl_sync[c*32+:32] = SYNC_WORD;
        ctl_sync_en[c] = 1'(gen_rand(2));
        ctl_sync_t[c*6+:6] = 6'(21 + gen_rand(12));
        gen_set_sync(c, SYNC_WORD, 200 + gen_rand(300));
        hitless_at[c] = 400 + gen_rand(3000);
        if (test == "car_flush_short") short_at[c] = 8 + gen_rand(4000);
      end
      idle_pct = 5;
      random_events = 1'b1;
    end else if (test == "car_loop8") begin
      run_symbols  = 5000;
      random_sched = 1'b0;
      for (int c = 0; c < 4 && c < N; c++) begin
        mod = c % 3;
        active[c] = 1'b1;
        gen_config(c, mod, 25.0, 40.0 * c + 10.0, 0.02 * (c + 1) * ((c % 2) ? -1.0 : 1.0));
        ctl_mod[c*2+:2] = mod[1:0];
        ctl_loop[c*32+:32] = 32'h0040_8686;
      end
      measure_lo[0] = 4000;
      measure_hi[0] = 5000;
      limit_deg = 3.5;
    end else if (test == "car_track_bpsk" || test == "car_track_qpsk" || test == "car_track_8psk") begin
      run_symbols = 9000;
      mod = test == "car_track_bpsk" ? 0 : test == "car_track_qpsk" ? 1 : 2;
      for (int c = 0; c < N; c++) begin
        active[c] = 1'b1;
        freq = (0.0001 + 0.00005 * c) * ((c % 2) ? -1.0 : 1.0);
        gen_config(c, mod, 25.0, gen_rand(360), freq);
        ctl_mod[c*2+:2] = mod[1:0];
        ctl_loop[c*32+:32] = 32'h0040_8686;
        phase_step_deg[c] = 0.6 * 180.0 / mod_order(mod) * ((c % 2) ? -1.0 : 1.0);
        phase_step_at[c] = 6000;
      end
      measure_lo[0] = 5000;
      measure_hi[0] = 6000;
      measure_lo[1] = 8000;
      measure_hi[1] = 9000;
      limit_deg = 3.5;
    end else if (test == "car_pullin_bpsk" || test == "car_pullin_qpsk" || test == "car_pullin_8psk") begin
      // ends of the stated pull-in range
      mod = test == "car_pullin_bpsk" ? 0 : test == "car_pullin_qpsk" ? 1 : 2;
      run_symbols = mod == 2 ? 7000 : 5000;
      expect_lock = 1'b1;
      for (int c = 0; c < N; c++) begin
        active[c] = 1'b1;
        if (mod == 2 && c % 4 == 3) freq = 0.05;
        else freq = 0.1 * ((c % 2) ? -1.0 : 1.0) - 0.0003 * (c / 2);
        gen_config(c, mod, mod == 2 ? 20.0 : 10.0, gen_rand(360), freq);
        ctl_mod[c*2+:2] = mod[1:0];
        ctl_loop[c*32+:32] = 32'h0040_8686;
      end
      measure_lo[0] = run_symbols - 500;
      measure_hi[0] = run_symbols;
      limit_deg = mod == 2 ? 5.0 : 20.0;
      // symbol errors at 10 dB are not slips
      wrong_limit = mod == 2 ? 0 : 5;
    end else if (test == "car_coh_offset") begin
      // From symbol 2790 the points are skewed so that the tracking windows read C near 64
      // and S near 96, with the small angle inside the hit cone and the large one outside.
      // Only the phasor length passes the coherent flag, and the carrier lock must rise at
      // the first tracking window.
      run_symbols = 4000;
      lock_by = 3072;
      for (int c = 0; c < N; c++) begin
        active[c] = 1'b1;
        freq = 0.05 * ((c % 2) ? -1.0 : 1.0);
        gen_config(c, 1, 25.0, gen_rand(360), freq);
        gen_set_skew(c, 2790, 11.54, 30.0);
        ctl_mod[c*2+:2] = 2'd1;
        ctl_loop[c*32+:32] = 32'h0040_8684;
      end
    end else if (test == "car_recheck") begin
      // A carrier step of 1.5% or 2.5% of Rs after the estimate leaves the QPSK loop past
      // its hold-in range. The second estimate on the centred stream must load the loop in
      // time to lock by symbol 4000, where a restart on low windows would lock near 5400.
      run_symbols = 4000;
      lock_by = 4000;
      ramp_len = 1 << 30;
      for (int c = 0; c < N; c++) begin
        active[c] = 1'b1;
        freq = 0.05 * ((c % 2) ? -1.0 : 1.0);
        gen_config(c, 1, 20.0, gen_rand(360), freq);
        ctl_mod[c*2+:2] = 2'd1;
        ctl_loop[c*32+:32] = 32'h0040_8684;
        ramp_at[c] = est_close(1) + 20;
        ramp_cps[c] = ((c / 2 % 2) ? 0.025 : 0.015) * ((c / 4 % 2) ? -1.0 : 1.0);
      end
    end else if (test == "car_lock_qpsk_6db") begin
      // the lock-time target: QPSK at 6 dB from plus and minus 10% within 4000 symbols,
      // and with the word on within the stated 8864
      run_symbols = 8864;
      lock_by = 4000;
      lock_by_word = 8864;
      for (int c = 0; c < N; c++) begin
        active[c] = 1'b1;
        freq = 0.1 * ((c % 2) ? -1.0 : 1.0);
        gen_config(c, 1, 6.0, gen_rand(360), freq);
        ctl_mod[c*2+:2] = 2'd1;
        ctl_loop[c*32+:32] = 32'h0040_8684;
        if (c / 2 % 2) begin
          word_on(c, 30, 256);
        end
      end
    end else if (test == "car_8psk_false_lock") begin
      // offsets outside the 8psk range, with and without the sync word
      run_symbols = 9000;
      expect_no_lock = 1'b1;
      for (int c = 0; c < N; c++) begin
        active[c] = 1'b1;
        freq = (c % 3 == 0) ? 0.15 : (c % 3 == 1) ? 0.2 : 0.125;
        if (c % 2) freq = -freq;
        gen_config(c, 2, 20.0, gen_rand(360), freq);
        ctl_mod[c*2+:2] = 2'd2;
        ctl_loop[c*32+:32] = 32'h0040_8686;
        ctl_sync[c*32+:32] = SYNC_WORD;
        ctl_sync_en[c] = 1'(c / 2 % 2);
        gen_set_sync(c, SYNC_WORD, 256);
      end
    end else if (test == "car_reject") begin
      // carriers past the range, whose estimates return the word to zero
      run_symbols = 9000;
      expect_no_lock = 1'b1;
      check_returned = 1'b1;
      for (int c = 0; c < N; c++) begin
        mod = 1 + (c % 2);
        active[c] = 1'b1;
        freq = mod == 2 ? ((c / 2 % 2) ? 0.15 : 0.135) : ((c / 2 % 2) ? 0.2 : 0.15);
        if (c / 4 % 2) freq = -freq;
        gen_config(c, mod, 20.0, gen_rand(360), freq);
        ctl_mod[c*2+:2] = mod[1:0];
        ctl_loop[c*32+:32] = 32'h0040_8686;
      end
    end else if (test == "car_8psk_low_snr") begin
      // 8psk at 5 dB, below the tracking threshold
      run_symbols = 16000;
      expect_no_lock = 1'b1;
      for (int c = 0; c < N; c++) begin
        active[c] = 1'b1;
        freq = 0.07 + 0.0025 * (c / 2);
        if (c % 2) freq = -freq;
        gen_config(c, 2, 5.0, gen_rand(360), freq);
        gen_set_agc(c);
        ctl_mod[c*2+:2] = 2'd2;
        ctl_loop[c*32+:32] = 32'h0040_8686;
      end
    end else if (test == "car_gear") begin
      // locked at 25 dB, then noise alone
      run_symbols = 8000;
      noise_at = 5000;
      for (int c = 0; c < N; c++) begin
        mod = c % 3;
        active[c] = 1'b1;
        gen_config(c, mod, 25.0, gen_rand(360), 0.0001);
        ctl_mod[c*2+:2] = mod[1:0];
        ctl_loop[c*32+:32] = 32'h0040_8686;
      end
    end else if (test == "car_hitless") begin
      run_symbols  = 7000;
      expect_lock  = 1'b1;
      expect_slips = 0;
      for (int c = 0; c < N; c++) begin
        mod = 1 + (c % 2);
        active[c] = 1'b1;
        gen_config(c, mod, 20.0, gen_rand(360), 0.03);
        ctl_mod[c*2+:2] = mod[1:0];
        ctl_loop[c*32+:32] = 32'h0040_8686;
        ctl_mf_fstep[c*32+:32] = ((c % 2) ? -32'sd21474836 : 32'sd21474836);
        hitless_at[c] = 5000;
      end
      measure_lo[0] = 4900;
      measure_hi[0] = 5400;
      limit_deg = 5.3;
    end else if (test == "car_slip" || test == "car_slip_sync") begin
      // a carrier step past the tracking loop's hold-in range for 600 symbols turns the
      // constellation; with the sync word on, the finds undo the rotations
      run_symbols = test == "car_slip" ? 11000 : 13000;
      ramp_len = 600;
      slips_at_least = 1;
      for (int c = 0; c < N; c++) begin
        mod = 1 + (c % 2);
        active[c] = 1'b1;
        gen_config(c, mod, 25.0, gen_rand(360), 0.01);
        ctl_mod[c*2+:2] = mod[1:0];
        ctl_loop[c*32+:32] = 32'h0040_8686;
        ramp_at[c] = 9000;
        ramp_cps[c] = ((c / 2) % 2 ? -0.004 : 0.004) / mod_order(mod);
        if (test == "car_slip_sync") begin
          word_on(c, 32, 300);
        end
      end
      if (test == "car_slip_sync") begin
        expect_absolute = 1'b1;
        measure_lo[0] = 12000;
        measure_hi[0] = 13000;
        limit_deg = 5.0;
      end
    end else if (test == "car_hold") begin
      // a carrier step of exactly Rs/8 after the lock keeps 8PSK coherent on another
      // candidate, which the lock checks must reject and the next acquisition must correct
      run_symbols = 24000;
      ramp_len = 1 << 30;
      expect_drop = 1'b1;
      expect_lock = 1'b1;
      for (int c = 0; c < N; c++) begin
        active[c] = 1'b1;
        freq = (c % 2) ? -0.05 : 0.05;
        gen_config(c, 2, 25.0, gen_rand(360), freq);
        ctl_mod[c*2+:2] = 2'd2;
        ctl_loop[c*32+:32] = 32'h0040_8686;
        ramp_at[c] = 6000;
        ramp_cps[c] = (c % 2) ? 0.125 : -0.125;
      end
      measure_lo[0] = run_symbols - 1000;
      measure_hi[0] = run_symbols;
      limit_deg = 5.0;
    end else if (test == "car_sync") begin
      // a sector step hides from the loop, the sync word finds and removes it
      run_symbols = 8000;
      expect_absolute = 1'b1;
      for (int c = 0; c < N; c++) begin
        mod = c % 3;
        active[c] = 1'b1;
        gen_config(c, mod, 20.0, 360.0 * (c % mod_order(mod)) / mod_order(mod) + 5.0, 0.02);
        ctl_mod[c*2+:2] = mod[1:0];
        ctl_loop[c*32+:32] = 32'h0040_8686;
        word_on(c, 32, 300);
        phase_step_at[c]  = 6000;
        phase_step_deg[c] = 360.0 * (1 + c % (mod_order(mod) - 1)) / mod_order(mod);
      end
      measure_lo[0] = 7000;
      measure_hi[0] = 8000;
      limit_deg = 5.0;
      expect_slips = 1;
    end else if (test == "car_tags") begin
      // hitless tokens around the estimate in flight keep it, a restart sends another
      run_symbols = 3600;
      for (int c = 0; c < N; c++) begin
        active[c] = 1'b1;
        gen_config(c, 1, 20.0, gen_rand(360), 0.05);
        ctl_mod[c*2+:2] = 2'd1;
        ctl_loop[c*32+:32] = 32'h0040_8686;
        hitless_at[c] = est_close(1) + 8 + c + ((c >= 6) ? 3 : 0);
        expect_estimates[c] = 1;
        if (c == N - 1) begin
          // an overflow restart while the estimate is in flight
          hitless_at[c] = -1;
          restart_at[c] = est_close(1) + 14;
          expect_estimates[c] = 2;
        end
      end
    end else if (test == "car_sync_t") begin
      // finds below 32 matches: QPSK at 7 dB has symbol errors in about half of the words
      run_symbols = 12000;
      expect_lock = 1'b1;
      noisy_words_min = 8;
      agree_min = 0.95;
      for (int c = 0; c < N; c++) begin
        channel_on(c, 1, 7.0, 0.05 * ((c % 2) ? -1.0 : 1.0), 32'h0040_8684);
        word_on(c, 26, 256);
      end
    end else if (test == "car_sync_false") begin
      // one stray copy of the word under rotation M/2 after lock, ending 128 symbols before a
      // word: a single find under a nonzero rotation that must change nothing
      run_symbols = 8000;
      expect_absolute = 1'b1;
      expect_slips = 0;
      for (int c = 0; c < N; c++) begin
        mod = c % 2;
        channel_on(c, mod, 20.0, 0.02 * ((c % 2) ? -1.0 : 1.0), 32'h0040_8686);
        word_on(c, 32, 256);
        gen_set_stray(c, 256 * (20 + c % 4) + 96, mod_order(mod) / 2);
      end
      measure_lo[0] = 4800;
      measure_hi[0] = 8000;
      limit_deg = 5.0;
    end else if (test == "car_sync_sector") begin
      // a sector step hides from the loop and the slip detector, and the flywheel turns it
      // back at the first word after it, the word ending at output symbol 6191
      run_symbols = 8000;
      expect_absolute = 1'b1;
      slip_expect = '{6191, 0, 0, 0};
      slip_expect_count = 1;
      hold_lock = 1'b1;
      for (int c = 0; c < N; c++) begin
        mod = c % 3;
        channel_on(c, mod, 20.0, 0.02, 32'h0040_8686);
        word_on(c, 30, 256);
        phase_step_at[c]  = 6000;
        phase_step_deg[c] = 360.0 * (1 + c % (mod_order(mod) - 1)) / mod_order(mod);
      end
      measure_lo[0] = 7000;
      measure_hi[0] = 8000;
      limit_deg = 5.0;
    end else if (test == "car_sync_rise") begin
      // Words end on long closes, so one ends on the rising symbol of the carrier lock at
      // 3071, after a sector step that a frame lock found before the carrier lock would have
      // turned back there. The rising symbol forgets that frame lock and its find becomes the
      // previous find. The word at 3327 sets a frame lock without a turn, and the word at
      // 3583 is its first hit, which turns without a slip and sets the lock at 3584.
      run_symbols = 6000;
      expect_absolute = 1'b1;
      expect_slips = 0;
      lock_by = 4000;
      lock_exact = 3584;
      hold_lock = 1'b1;
      for (int c = 0; c < N; c++) begin
        mod = c % 2;
        word_at_closes(c, mod, 20.0);
        phase_step_at[c]  = 2900;
        phase_step_deg[c] = 360.0 * (1 + c % (mod_order(mod) - 1)) / mod_order(mod);
      end
      measure_lo[0] = 3600;
      measure_hi[0] = 6000;
      limit_deg = 5.0;
    end else if (test == "car_sync_period") begin
      // A copy of the word ends at 3171, 100 symbols after the find on the rising symbol at
      // 3071, so a frame lock is set with a period of 100, without a turn or the lock. The
      // four windows it expects hold data, the frame lock ends at 3571, and the words at 3583
      // and, after a sector step, 3839 are single finds. The word at 4095 sets the frame lock
      // again, and its first hit at 4351 turns the step back and sets the lock at 4352
      // without a slip.
      run_symbols = 6000;
      expect_absolute = 1'b1;
      expect_slips = 0;
      lock_by = 4000;
      lock_exact = 4352;
      hold_lock = 1'b1;
      for (int c = 0; c < N; c++) begin
        mod = c % 2;
        word_at_closes(c, mod, 25.0);
        gen_set_stray(c, 3124, 0);
        phase_step_at[c]  = 3700;
        phase_step_deg[c] = 360.0 * (1 + c % (mod_order(mod) - 1)) / mod_order(mod);
      end
      measure_lo[0] = 4400;
      measure_hi[0] = 6000;
      limit_deg = 5.0;
    end else if (test == "car_sync_search") begin
      // A copy of the word under rotation M/2 ends at 3171, after the find on the rising
      // symbol at 3071. Each find of another rotation only replaces the previous find, so the
      // words at 3327 and 3583 set the frame lock and its hit at 3839 sets the lock at 3840.
      run_symbols = 6000;
      expect_absolute = 1'b1;
      expect_slips = 0;
      lock_by = 4000;
      lock_exact = 3840;
      hold_lock = 1'b1;
      for (int c = 0; c < N; c++) begin
        mod = c % 2;
        word_at_closes(c, mod, 25.0);
        gen_set_stray(c, 3124, mod_order(mod) / 2);
      end
      measure_lo[0] = 3900;
      measure_hi[0] = 6000;
      limit_deg = 5.0;
    end else if (test == "car_sync_misses") begin
      // Words end at 255 modulo 256. After the lock three words are missing, which the
      // flywheel survives, so a sector step at 4700 is turned back at the next word (4863)
      // across a hitless token. Then four words are missing, the frame lock ends at 6143 with
      // the lock held, and a second step at 6250 is turned back only when the second word
      // after it (6655) sets the frame lock again.
      run_symbols = 8000;
      expect_absolute = 1'b1;
      hold_lock = 1'b1;
      slip_expect = '{4863, 6655, 0, 0};
      slip_expect_count = 2;
      for (int c = 0; c < N; c++) begin
        mod = c % 2;
        word_at_closes(c, mod, 25.0);
        gen_set_gap(c, 0, 4000, 4700);
        gen_set_gap(c, 1, 5200, 6200);
        hitless_at[c] = 4800;
        phase_step_at[c] = 4700;
        phase_step2_at[c] = 6250;
        phase_step_deg[c] = 360.0 / mod_order(mod);
      end
      measure_lo[0] = 6700;
      measure_hi[0] = 8000;
      limit_deg = 5.0;
    end else if (test == "car_sync_seen" || test == "car_slip_once") begin
      // Slips that the detector counts are turned back at the next find without a count. A
      // word can also turn the decisions back before the detector has counted the turn.
      // car_slip_once then requires one slip per sector jump of the carrier phase during the
      // ramp, and one for a step of a sector at 11500, which only the word can see.
      run_symbols = 13000;
      ramp_len = 600;
      slips_at_least = 1;
      expect_absolute = 1'b1;
      check_seen = test == "car_sync_seen";
      check_jumps = test == "car_slip_once";
      for (int c = 0; c < N; c++) begin
        mod = 1 + (c % 2);
        channel_on(c, mod, 25.0, 0.01, 32'h0040_8686);
        ramp_at[c]  = 9000;
        ramp_cps[c] = ((c / 2) % 2 ? -0.004 : 0.004) / mod_order(mod);
        word_on(c, 30, 300);
        if (check_jumps) begin
          phase_step_at[c]  = 11500;
          phase_step_deg[c] = 360.0 / mod_order(mod);
        end
      end
      measure_lo[0] = 12000;
      measure_hi[0] = 13000;
      limit_deg = 5.0;
    end else if (test == "car_sync_t32") begin
      // the 31 data symbols before each word repeat its first 31, turned by a sector where the
      // modulation has one that is not M/2, so 31 entries match one symbol into the word under
      // that rotation and only T = 32 keeps them from being found
      run_symbols = 8000;
      expect_absolute = 1'b1;
      expect_slips = 0;
      for (int c = 0; c < N; c++) begin
        mod = c % 3;
        channel_on(c, mod, 25.0, 0.02 * ((c % 2) ? -1.0 : 1.0), 32'h0040_8686);
        word_on(c, 32, 256);
        gen_set_lead(c, mod == 0 ? 0 : 1);
      end
      measure_lo[0] = 4800;
      measure_hi[0] = 8000;
      limit_deg = 5.0;
    end else begin
      fail($sformatf("unknown test %s", test));
    end
    max_cycles = 64'(run_symbols) * (4 * N + 32) + 2000;
  endtask

  // issue one item of a channel
  task automatic issue(input int c);
    int xi, xq;
    int hdr;
    int ontime;
    int got;
    int o_hdr, o_i, o_q, o_lock, o_carlock, o_track, o_slip, f_sym, f_ei, f_eq, f_track, f_rcnt;
    int e_vld, e_freq, e_acq;
    int new_mod;
    logic [31:0] new_loop;
    logic [31:0] new_fstep;
    logic [22:0] new_decim;
    bit hitless;
    bit flush;
    ontime = next_ontime[c];
    new_mod = int'(ctl_mod[c*2+:2]);
    new_loop = ctl_loop[c*32+:32];
    new_fstep = ctl_mf_fstep[c*32+:32];
    new_decim = {ctl_hb[c*3+:3], ctl_sps[c*20+:20]};
    hitless = 1'b0;
    flush = 1'b0;
    hdr = (c << 8) | (ontime << HDR_ONTIME);
    if (ontime && (short_flush[c] || random_events && sym_in[c] > 0 && gen_rand(2500) == 0)) begin
      // flushing recommit with a new modulation and loop setting, in car_flush_short
      // also 2 cycles after the last on-time item
      if (short_flush[c] && cyc - last_on[c] == 2) short_count++;
      short_flush[c] = 1'b0;
      want_flush[c] = 1'b1;
      new_mod = gen_rand(3);
      new_loop = random_loop();
      ctl_mod[c*2+:2] <= new_mod[1:0];
      ctl_loop[c*32+:32] <= new_loop;
      if (random_events) begin
        new_decim = spread_decim(c, epoch[c] + 1);
        {ctl_hb[c*3+:3], ctl_sps[c*20+:20]} <= new_decim;
      end
      gen_set_mod(c, new_mod);
    end else if (ontime && random_events && sym_in[c] > 0 && gen_rand(2500) == 0) begin
      want_restart[c] = 1'b1;
    end
    if (ontime && want_flush[c]) begin
      want_flush[c] = 1'b0;
      epoch[c] = (epoch[c] + 1) % 16;
      hdr |= (1 << HDR_TOK) | (1 << HDR_FLUSH);
      flush = 1'b1;
    end else if (want_restart[c] && gen_rand(2) == 0) begin
      want_restart[c] = 1'b0;
      hdr |= (1 << HDR_FLUSH) | (1 << HDR_RESTART);
      flush = 1'b1;
    end else if (want_hitless[c] && (ontime || gen_rand(2) == 0)) begin
      // a hitless token on a mid item becomes active at the next on-time item
      want_hitless[c] = 1'b0;
      epoch[c] = (epoch[c] + 1) % 16;
      hdr |= (1 << HDR_TOK);
      hitless = 1'b1;
      if (random_events) begin
        new_fstep = 32'(gen_rand(42949673) - 21474836);
        ctl_mf_fstep[c*32+:32] <= new_fstep;
        hitless_at[c] = sym_in[c] + 300 + gen_rand(3000);
      end
    end
    hdr |= epoch[c] << 4;
    if (flush) begin
      rcnt[c] = (rcnt[c] + 1) % 4;
      sym_in[c] = 0;
      pend_vld[c] = 1'b0;
      gen_flush(c);
    end
    if (hitless) begin
      // the tuner moves the carrier and the matched filter's word follows at once
      gen_freq_step(c, -2.0 * $itor($signed(new_fstep)) / 4294967296.0);
      gen_add_word(c, int'(new_fstep));
    end
    if (ontime && sym_in[c] == noise_at) gen_set_esn0(c, -20.0);
    if (ontime && sym_in[c] == phase_step_at[c]) gen_phase_step(c, phase_step_deg[c]);
    if (ontime && sym_in[c] == phase_step2_at[c]) gen_phase_step(c, phase_step_deg[c]);
    if (ontime && sym_in[c] == ramp_at[c]) gen_freq_step(c, ramp_cps[c]);
    if (ontime && ramp_at[c] >= 0 && sym_in[c] == ramp_at[c] + ramp_len) begin
      gen_freq_step(c, -ramp_cps[c]);
    end
    // an estimate is added to the word after the on-time item of its symbol plus 8 if the
    // restart count still holds
    if (ontime && pend_vld[c] && sym_in[c] % 256 == pend_sym[c]) begin
      pend_vld[c] = 1'b0;
      if (pend_rcnt[c] == rcnt[c]) gen_add_word(c, pend_word[c]);
    end
    gen_item(c, ontime, xi, xq);
    eq_vld <= 1'b1;
    eq_hdr <= 13'(hdr);
    eq_i <= 18'(xi);
    eq_q <= 18'(xq);
    eq_mf_i <= 18'(xi);
    eq_mf_q <= 18'(xq);
    got = car_model_item(
        hdr,
        xi,
        xq,
        xi,
        xq,
        new_mod,
        int'(new_loop),
        int'(ctl_sync[c*32+:32]),
        int'(ctl_sync_en[c]),
        int'(ctl_sync_t[c*6+:6]),
        int'(new_fstep),
        int'(new_decim[22:20]),
        int'(new_decim[19:0]),
        o_hdr,
        o_i,
        o_q,
        o_lock,
        o_carlock,
        o_track,
        o_slip,
        f_sym,
        f_ei,
        f_eq,
        f_track,
        f_rcnt,
        e_vld,
        e_freq,
        e_acq
    );
    if (got != ontime) fail("model output count differs from the on-time items");
    if (ontime) begin
      exp_out.push_back('{cyc + LATENCY, o_hdr, o_i, o_q, o_lock, o_carlock, o_track, o_slip});
      exp_fb.push_back('{cyc + FB_LATENCY, c, f_sym, f_ei, f_eq, f_track, f_rcnt, xi, xq});
      if (e_vld) begin
        if (check_returned) check_return(c, e_freq, e_acq);
        exp_est.push_back('{cyc + EST_LATENCY, c, f_rcnt, f_sym, e_freq, e_acq});
        pend_vld[c]  = 1'b1;
        pend_sym[c]  = (f_sym + EST_DELAY) % 256;
        pend_rcnt[c] = f_rcnt;
        pend_word[c] = e_freq;
      end
      last_on[c] = cyc;
      sym_in[c]++;
      issued[c]++;
      if (sym_in[c] == hitless_at[c]) want_hitless[c] = 1'b1;
      if (sym_in[c] == restart_at[c]) want_restart[c] = 1'b1;
    end
    last_item[c]   = cyc;
    next_ontime[c] = !ontime;
    if (ontime && short_at[c] >= 0 && sym_in[c] == short_at[c]) begin
      short_flush[c] = 1'b1;
      next_ontime[c] = 1'b1;
      short_at[c] = 8 + gen_rand(4000);
    end
    prev_ch = c;
  endtask

  function automatic bit eligible(input int c);
    if (!active[c] || c == prev_ch || issued[c] >= run_symbols && next_ontime[c]) return 1'b0;
    if (short_flush[c]) return cyc - last_item[c] >= 2;
    if (next_ontime[c]) return (cyc - last_on[c] >= SPACING) && (cyc - last_item[c] >= 2);
    return cyc - last_item[c] >= 2;
  endfunction

  // stimulus
  always @(posedge clk) begin
    if (!rst_n) eq_vld <= 1'b0;
    if (rst_n) begin
      int pick;
      int cand [$];
      cyc <= cyc + 1;
      if (!eq_vld || last_item[prev_ch] != cyc - 1) prev_ch = -1;
      eq_vld  <= 1'b0;
      eq_hdr  <= 13'(gen_rand(8192));
      eq_i    <= 18'(gen_rand(262144));
      eq_q    <= 18'(gen_rand(262144));
      eq_mf_i <= 18'(gen_rand(262144));
      eq_mf_q <= 18'(gen_rand(262144));
      if (random_sched) begin
        cand = {};
        for (int c = 0; c < N; c++) if (eligible(c)) cand.push_back(c);
        for (int c = 0; c < N; c++) begin
          if (short_flush[c] && eligible(c)) begin
            cand = {c};
            force_issue = 1'b1;
          end
        end
        if (cand.size() > 0 && (gen_rand(100) >= idle_pct || force_issue)) begin
          force_issue = 1'b0;
          pick = cand[gen_rand(cand.size())];
          issue(pick);
        end
      end else begin
        // four channels, every on-time item exactly 8 cycles after the last
        pick = int'(cyc % 8) % 4;
        if (pick < N && active[pick] && (next_ontime[pick] == (cyc % 8 < 4)) && eligible(
                pick
            )) begin
          issue(pick);
        end
      end
    end
  end

  // checks
  always @(posedge clk) begin
    if (!rst_n && (car_vld || car_fb_vld || car_est_vld)) fail("output valid in reset");
    if (rst_n) begin
      if (exp_out.size() > 0 && exp_out[0].due < cyc - 1) fail("missing output symbol");
      if (exp_fb.size() > 0 && exp_fb[0].due < cyc - 1) fail("missing feedback");
      if (exp_est.size() > 0 && exp_est[0].due < cyc - 1) fail("missing estimate");
      if (car_vld) begin
        out_t e;
        int   c;
        int   m;
        if (exp_out.size() == 0) fail("unexpected output symbol");
        e = exp_out.pop_front();
        if (e.due != cyc - 1) fail($sformatf("output latency: due %0d seen %0d", e.due, cyc - 1));
        if (int'(car_hdr) != e.hdr || $signed(
                car_i
            ) != e.i || $signed(
                car_q
            ) != e.q || int'(car_lock) != e.lock || int'(car_carlock) != e.carlock ||
                int'(car_track) != e.track || int'(car_slip) != e.slip) begin
          $display(
              "cycle %0d: got hdr %h i %0d q %0d lock %0d carlock %0d track %0d slip %0d, expected hdr %h i %0d q %0d lock %0d carlock %0d track %0d slip %0d",
              cyc, car_hdr, $signed(car_i), $signed(car_q), car_lock, car_carlock, car_track,
              car_slip, e.hdr, e.i, e.q, e.lock, e.carlock, e.track, e.slip);
          fail("output symbol differs from the reference model");
        end
        compared++;
        c = int'(car_hdr[12:8]);
        if (car_hdr[HDR_FLUSH]) sym_out[c] = 0;
        m = 0;
        for (int w = 0; w < 2; w++) begin
          if (sym_out[c] >= measure_lo[w] && sym_out[c] < measure_hi[w]) m = 1;
        end
        gen_check(c, $signed(car_i), $signed(car_q), m, int'(car_hdr[HDR_FLUSH]));
        check_words(c);
        if (car_track) track_seen[c] = 1'b1;
        if (car_lock) lock_count[c]++;
        if (car_lock && first_lock[c] < 0) first_lock[c] = sym_out[c];
        if (car_lock && sym_out[c] >= run_symbols - 500) lock_tail[c]++;
        if (car_slip && slip_count[c] < 4) slip_sym[c][slip_count[c]] = sym_out[c];
        if (car_slip) slip_count[c]++;
        if (car_slip && sym_out[c] < phase_step_at[c]) slips_before_step[c]++;
        if (!car_lock && first_lock[c] >= 0) lock_drops[c]++;
        if (noise_at >= 0) check_gear(c);
        if (m && track_seen[c] && !car_track) track_lost[c] = 1'b1;
        sym_out[c]++;
      end
      if (car_fb_vld) begin
        fb_t f;
        if (exp_fb.size() == 0) fail("unexpected feedback");
        f = exp_fb.pop_front();
        if (f.due != cyc - 1) fail("feedback latency");
        if (int'(car_fb_ch) != f.ch || int'(car_fb_sym) != f.sym || $signed(
                car_fb_err_i
            ) != f.ei || $signed(
                car_fb_err_q
            ) != f.eq || int'(car_fb_track) != f.track || int'(car_fb_rcnt) != f.rcnt) begin
          $display(
              "cycle %0d: fb got ch %0d sym %0d err %0d %0d track %0d rcnt %0d, expected ch %0d sym %0d err %0d %0d track %0d rcnt %0d",
              cyc, car_fb_ch, car_fb_sym, $signed(car_fb_err_i), $signed(car_fb_err_q),
              car_fb_track, car_fb_rcnt, f.ch, f.sym, f.ei, f.eq, f.track, f.rcnt);
          fail("feedback differs from the reference model");
        end
        fb_compared++;
        check_fb_frame(f);
      end
      if (car_est_vld) begin
        est_t s;
        if (exp_est.size() == 0) fail("unexpected estimate");
        s = exp_est.pop_front();
        if (s.due != cyc - 1) fail("estimate latency");
        if (int'(car_est_ch) != s.ch || int'(car_est_rcnt) != s.rcnt || int'(car_est_sym) != s.sym ||
            int'(car_est_freq) != s.freq || int'(car_est_acq) != s.acq) begin
          $display(
              "cycle %0d: estimate got ch %0d rcnt %0d sym %0d freq %h acq %0d, expected %0d %0d %0d %h %0d",
              cyc, car_est_ch, car_est_rcnt, car_est_sym, car_est_freq, car_est_acq, s.ch, s.rcnt,
              s.sym, s.freq, s.acq);
          fail("estimate differs from the reference model");
        end
        est_compared++;
        est_count[s.ch]++;
      end
    end
  end

  // The next estimate after a returned one comes E + 9 symbols after the restart on
  // its load symbol. The word of the generator holds every estimate applied so far.
  task automatic check_return(input int c, input int freq, input int acq);
    int m;
    int sum;
    m = int'(ctl_mod[c*2+:2]) + 1;
    if (returned_due[c] >= 0 && sym_in[c] != returned_due[c])
      fail($sformatf("channel %0d: estimate at symbol %0d after a returned one, expected at %0d",
                     c, sym_in[c], returned_due[c]));
    returned_due[c] = -1;
    sum = gen_word(c) + freq;
    if (acq && (sum >= (1 << (15 - m)) || sum <= -(1 << (15 - m))))
      fail($sformatf("channel %0d: estimate flagged as returned leaves the word at %0d", c, sum));
    if (sum < (1 << (15 - m)) && sum > -(1 << (15 - m))) begin
      returned_count[c]++;
      returned_due[c] = sym_in[c] + EST_DELAY + 1 + est_close(m - 1) + 9;
    end
  endtask

  // symbol errors inside words, agreement after lock and the turns at word ends
  task automatic check_words(input int c);
    int amb;
    int pos;
    amb = gen_last_amb(c);
    pos = gen_last_pos(c);
    if (car_carlock && first_carlock[c] < 0) begin
      first_carlock[c] = sym_out[c];
      if (check_jumps) gen_track_jumps(c);
    end
    if (ctl_sync_en[c] && car_lock && !carlock_prev[c])
      fail($sformatf("channel %0d: lock on the rising symbol of the carrier lock", c));
    carlock_prev[c] = car_carlock;

    // 64 symbols from every rise of the lock, ended early by a flush
    if (car_hdr[HDR_FLUSH]) judge_early(c);
    if (ctl_sync_en[c] && car_lock && !lock_prev[c]) begin
      judge_early(c);
      early_open[c] = random_finds(c) < 1.0e-3;
    end
    lock_prev[c] = car_lock;
    if (early_open[c] && amb >= 0) begin
      early_total[c]++;
      if (amb == 0) early_agree[c]++;
      if (early_total[c] == 64) judge_early(c);
    end
    if (first_lock[c] >= 0 && amb >= 0) begin
      total_lock[c]++;
      if (amb == 0) agree_lock[c]++;
    end
    if (pos == 0) word_errors[c] = 0;
    if (pos >= 0 && pos < 32 && amb != 0) word_errors[c]++;
    if (pos == 31 && first_lock[c] >= 0 && word_errors[c] >= 1 && word_errors[c] <= 6)
      noisy_words[c]++;
    // a word end that turns the decisions back after a slip of the detector counts nothing
    if (check_seen) begin
      if (car_slip && pos != 31) slip_seen[c] = 1'b1;
      if (pos == 31) begin
        end_amb[c]  = amb;
        end_slip[c] = car_slip;
      end
      if (pos == 32 && end_amb[c] > 0 && amb == 0) begin
        if (slip_seen[c] && !end_slip[c]) seen_turns[c]++;
        slip_seen[c] = 1'b0;
      end
    end
  endtask

  // hard-limited M-th power terms of an output symbol
  function automatic void coherent_terms(input int mod, input longint yi, input longint yq,
                                         output int c_term, output int s_term);
    longint abs_i, abs_q, e, r, k;
    abs_i = yi < 0 ? -yi : yi;
    abs_q = yq < 0 ? -yq : yq;
    if (mod == 0 || mod == 2 && 128 * abs_q <= 53 * abs_i) begin
      e = yi < 0 ? -yq : yq;
      r = abs_i;
    end else if (mod == 2 && 128 * abs_i <= 53 * abs_q) begin
      e = yq < 0 ? yi : -yi;
      r = abs_q;
    end else begin
      e = (45 * ((yi < 0 ? -yq : yq) - (yq < 0 ? -yi : yi))) >>> 6;
      r = (45 * (abs_i + abs_q)) >>> 6;
    end
    k = mod == 0 ? 256 : mod == 1 ? 106 : 51;
    c_term = 256 * (e < 0 ? -e : e) < k * r ? 1 : -1;
    s_term = e >= 0 ? 1 : -1;
  endfunction

  // Tracking ends only with a restart. On noise the restart comes with the second long window
  // in a row below 64, so a noise window at 64 or more delays it by at least one window.
  task automatic check_gear(input int c);
    int c_term, s_term, magnitude;
    int k;
    k = sym_out[c];
    if (k == noise_at - 1) track_at_noise[c] = car_track;
    if (gear_aligned[c]) begin
      coherent_terms(int'(ctl_mod[c*2+:2]), $signed(car_i), $signed(car_q), c_term, s_term);
      gear_sum_c[c] += c_term;
      gear_sum_s[c] += s_term;
      if ((k - gear_rise[c]) % 256 == 0) begin
        magnitude = (gear_sum_c[c] < 0 ? -gear_sum_c[c] : gear_sum_c[c]) +
            (gear_sum_s[c] < 0 ? -gear_sum_s[c] : gear_sum_s[c]);
        gear_low[c] = magnitude < 64 ? gear_low[c] + 1 : 0;
        if (k - 255 >= noise_at && magnitude >= 64) noise_high[c]++;
        if (k >= noise_at && gear_low[c] == 2 && gear_due[c] < 0) gear_due[c] = k;
        gear_sum_c[c] = 0;
        gear_sum_s[c] = 0;
      end
    end
    if (car_track && (gear_drop[c] >= 0 || gear_aligned[c] && gear_low[c] >= 2)) track_late[c]++;
    if (k >= noise_at && !car_track && track_prev[c] && gear_drop[c] < 0) gear_drop[c] = k;

    // the first tracking symbol closes a long window
    if (car_track && !track_prev[c]) begin
      gear_aligned[c] = 1'b1;
      gear_rise[c] = k;
      gear_sum_c[c] = 0;
      gear_sum_s[c] = 0;
      gear_low[c] = 0;
    end
    if (!car_track) gear_aligned[c] = 1'b0;
    track_prev[c] = car_track;
  endtask

  // A find on random data before the word sets the lock on whatever rotation it matched, so
  // the sent points are expected only where such finds are rare. M p_T is the chance that a
  // window of random data reaches T under some rotation.
  function automatic real random_finds(input int c);
    int m;
    real p, choose, tail;
    m = mod_order(int'(ctl_mod[c*2+:2]));
    p = 1.0 / m;
    choose = 1.0;
    tail = 0.0;
    for (int k = 0; k <= 32; k++) begin
      if (k >= int'(ctl_sync_t[c*6+:6]))
        tail += choose * p ** real'(k) * (1.0 - p) ** real'(32 - k);
      choose = choose * (32 - k) / (k + 1);
    end
    return m * tail * gen_frame(c);
  endfunction

  task automatic judge_early(input int c);
    if (early_total[c] > 0 && 2 * early_agree[c] < early_total[c])
      fail($sformatf("channel %0d: lock with the word set on turned decisions", c));
    early_open[c]  = 1'b0;
    early_agree[c] = 0;
    early_total[c] = 0;
  endtask

  // the input plus the returned error is the decided point in the equalizer
  // frame, so its modulus is the table amplitude scaled to the radius, 4 x 2047
  task automatic check_fb_frame(input fb_t f);
    real pi, pq, mag, tol, radius;
    radius = 4.0 * 2047.0;
    if (f.xi > 60000 || f.xi < -60000 || f.xq > 60000 || f.xq < -60000) return;
    pi  = f.xi + $signed(car_fb_err_i);
    pq  = f.xq + $signed(car_fb_err_q);
    mag = $sqrt(pi * pi + pq * pq);
    tol = 6.0 + 2.0e-4 * $sqrt(real'(f.xi) * f.xi + real'(f.xq) * f.xq);
    if (mag < radius - tol || mag > radius + tol) begin
      $display("x %0d %0d, error %0d %0d, modulus %0.1f", f.xi, f.xq, $signed(car_fb_err_i),
               $signed(car_fb_err_q), mag);
      fail("feedback error is not the decided point minus the input");
    end
  endtask

  // end of run and physical criteria
  task automatic finish_checks();
    int expected;
    string jump_fault;
    expected = 0;
    for (int c = 0; c < N; c++) if (active[c]) expected += run_symbols;
    if (compared + lost_out != expected)
      fail($sformatf("compared %0d symbols, expected %0d", compared, expected - lost_out));
    if (fb_compared + lost_fb != expected) fail("feedback count");
    if (reset_at != -1 && lost_out == 0) fail("reset did not meet traffic");
    $display("%0d flushing items 2 cycles after an on-time item", short_count);
    if (test == "car_flush_short" && short_count < N) fail("too few short flushes");
    for (int c = 0; c < N; c++) begin
      if (!active[c]) continue;
      $display("channel %0d: lock on %0d symbols (%0d of the last 500), %0d slips, %0d estimates",
               c, lock_count[c], lock_tail[c], slip_count[c], est_count[c]);
    end
    if (noise_at >= 0) begin
      for (int c = 0; c < N; c++) begin
        $display(
            "channel %0d: tracking before the noise %0d, dropped at symbol %0d (due %0d), %0d windows on noise at 64 or more, %0d late tracking symbols",
            c, track_at_noise[c], gear_drop[c], gear_due[c], noise_high[c], track_late[c]);
        if (!track_at_noise[c]) fail($sformatf("channel %0d: not tracking at 25 dB", c));
        if (gear_drop[c] < 0) fail($sformatf("channel %0d: still tracking at the end", c));
        if (track_late[c] != 0) fail($sformatf("channel %0d: tracking on noise", c));
      end
    end
    for (int c = 0; c < N; c++) begin
      if (!active[c]) continue;
      if (expect_no_lock && lock_count[c] != 0)
        fail($sformatf("channel %0d: lock declared outside the pull-in range", c));
      if (check_returned) begin
        $display("channel %0d: %0d estimates, %0d returned to zero, first carrier lock %0d", c,
                 est_count[c], returned_count[c], first_carlock[c]);
        if (returned_count[c] < 2)
          fail($sformatf("channel %0d: fewer than two returned estimates", c));
        if (first_carlock[c] >= 0)
          fail($sformatf("channel %0d: carrier lock after a returned estimate", c));
        if (returned_due[c] >= 0 && returned_due[c] < sym_in[c])
          fail($sformatf("channel %0d: no estimate after the returned one", c));
      end
      if (lock_by >= 0)
        $display(
            "channel %0d: first carrier lock at symbol %0d, first lock at symbol %0d",
            c,
            first_carlock[c],
            first_lock[c]
        );
      if (lock_by >= 0 && (first_carlock[c] < 0 || first_carlock[c] >= lock_by))
        fail($sformatf("channel %0d: no carrier lock within %0d symbols", c, lock_by));
      if (lock_by >= 0 && !ctl_sync_en[c] && (first_lock[c] < 0 || first_lock[c] >= lock_by))
        fail($sformatf("channel %0d: no lock within %0d symbols", c, lock_by));
      if (lock_by_word >= 0 && ctl_sync_en[c] &&
          (first_lock[c] < 0 || first_lock[c] >= lock_by_word))
        fail($sformatf("channel %0d: no lock with the word within %0d symbols", c, lock_by_word));
      judge_early(c);
      if (noisy_words_min >= 0) begin
        $display("channel %0d: %0d words with 1 to 6 errors after lock, %0d of %0d symbols agree",
                 c, noisy_words[c], agree_lock[c], total_lock[c]);
        if (noisy_words[c] < noisy_words_min)
          fail($sformatf("channel %0d: too few words with errors", c));
      end
      if (agree_min >= 0.0 && (total_lock[c] == 0 || agree_lock[c] < agree_min * total_lock[c]))
        fail($sformatf("channel %0d: decisions turned after lock", c));
      if (check_seen)
        $display("channel %0d: %0d turns after a slip of the detector", c, seen_turns[c]);
      if (check_jumps) begin
        $display("channel %0d: %0d sector jumps in the ramp, slips at symbols %0d %0d %0d %0d", c,
                 gen_jumps(c), slip_sym[c][0], slip_sym[c][1], slip_sym[c][2], slip_sym[c][3]);
        if (jump_fault == "" && (slips_before_step[c] != gen_jumps(c) ||
                                 slip_count[c] - slips_before_step[c] != 1))
          jump_fault = $sformatf(
              "channel %0d: %0d slips for %0d sector jumps in the ramp, %0d for the sector step",
              c, slips_before_step[c], gen_jumps(c), slip_count[c] - slips_before_step[c]);
      end
      if (check_seen && seen_turns[c] == 0)
        fail($sformatf("channel %0d: no turn after a slip of the detector", c));
      if (lock_exact >= 0 && first_lock[c] != lock_exact)
        fail($sformatf("channel %0d: lock at symbol %0d, expected %0d", c, first_lock[c], lock_exact
             ));
      if (expect_drop && lock_drops[c] == 0)
        fail($sformatf("channel %0d: carrier lock held on another candidate", c));
      if (hold_lock && lock_drops[c] != 0)
        fail($sformatf("channel %0d: lock clear on %0d symbols after it was set", c, lock_drops[c]
             ));
      if (slip_expect_count >= 0) begin
        if (slip_count[c] != slip_expect_count)
          fail($sformatf("channel %0d: %0d slips, expected %0d", c, slip_count[c], slip_expect_count
               ));
        for (int k = 0; k < slip_expect_count; k++) begin
          $display("channel %0d: slip at symbol %0d, expected at %0d", c, slip_sym[c][k],
                   slip_expect[k]);
          if (slip_sym[c][k] != slip_expect[k])
            fail($sformatf("channel %0d: slip off the word", c));
        end
      end
      if (expect_lock && lock_tail[c] != 500)
        fail($sformatf("channel %0d: not locked over the last 500 symbols", c));
      if (expect_slips >= 0 && slip_count[c] != expect_slips)
        fail($sformatf("channel %0d: %0d slips, expected %0d", c, slip_count[c], expect_slips));
      if (slip_count[c] < slips_at_least)
        fail($sformatf(
             "channel %0d: %0d slips, at least %0d expected", c, slip_count[c], slips_at_least));
      if (expect_estimates[c] >= 0 && est_count[c] != expect_estimates[c])
        fail($sformatf(
             "channel %0d: %0d estimates, expected %0d", c, est_count[c], expect_estimates[c]));
    end
    if (jump_fault != "") fail(jump_fault);
    if (measure_lo[0] >= 0) begin
      for (int c = 0; c < N; c++) begin
        if (!active[c]) continue;
        $display(
            "channel %0d: measured %0d, wrong %0d, ambiguity %0d, rms phase error %0.2f deg, tracking %0d",
            c, gen_measured(c), gen_wrong(c), gen_ambiguity(c), gen_rms_deg(c), track_seen[c]);
        if (gen_measured(c) == 0) fail("no symbol measured");
        if (gen_wrong(c) > wrong_limit) fail($sformatf("channel %0d: decisions slipped", c));
        if (gen_rms_deg(c) > limit_deg) fail($sformatf("channel %0d: phase error too large", c));
        if (!track_seen[c] || track_lost[c]) fail($sformatf("channel %0d: tracking not held", c));
        if (expect_absolute && gen_ambiguity(c) != 0)
          fail($sformatf("channel %0d: rotation not removed", c));
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "car_bitexact";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    gen_seed(seed);
    car_model_reset();
    cyc = 0;
    compared = 0;
    short_count = 0;
    fb_compared = 0;
    est_compared = 0;
    lost_out = 0;
    lost_fb = 0;
    lost_est = 0;
    prev_ch = -1;
    eq_vld = 1'b0;
    eq_hdr = '0;
    eq_i = '0;
    eq_q = '0;
    eq_mf_i = '0;
    eq_mf_q = '0;
    ctl_mod = '0;
    ctl_loop = '0;
    ctl_mf_fstep = '0;
    setup();
    #0.1 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    while (cyc < max_cycles) begin
      @(posedge clk);
      if (cyc == reset_at) begin
        // reset in mid-traffic, then traffic again from the first cycle after it
        #0.4 rst_n = 1'b0;
        repeat (2 + gen_rand(8)) @(posedge clk);
        lost_out += exp_out.size();
        lost_fb += exp_fb.size();
        lost_est += exp_est.size();
        exp_out = {};
        exp_fb  = {};
        exp_est = {};
        car_model_reset();
        prev_ch = -1;
        for (int c = 0; c < N; c++) begin
          want_flush[c] = 1'b1;
          want_restart[c] = 1'b0;
          want_hitless[c] = 1'b0;
          next_ontime[c] = 1'b1;
          sym_in[c] = 0;
          rcnt[c] = 0;
          epoch[c] = 0;
          pend_vld[c] = 1'b0;
        end
        #0.4 rst_n = 1'b1;
        force_issue = 1'b1;
        reset_at = -2;
      end
      begin
        bit done;
        done = exp_out.size() == 0 && exp_fb.size() == 0 && exp_est.size() == 0;
        for (int c = 0; c < N; c++) if (active[c] && issued[c] < run_symbols) done = 0;
        if (done && cyc > 20) begin
          finish_checks();
          $display("compared %0d symbols, %0d feedback words and %0d estimates", compared,
                   fb_compared, est_compared);
          $display("TEST PASSED");
          $finish;
          break;
        end
      end
    end
    if (cyc >= max_cycles) begin
      for (int c = 0; c < N; c++) $display("channel %0d: %0d symbols issued", c, issued[c]);
      fail("watchdog: run did not complete");
    end
  end

endmodule
