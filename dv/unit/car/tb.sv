`timescale 1ns / 1ps

module tb;

  localparam int N = `MCD_NUM_CHANNELS;
  localparam int LATENCY = 10;
  localparam int FB_LATENCY = 10;
  localparam int SPACING = 8;
  localparam int HDR_TOK = 0;
  localparam int HDR_FLUSH = 1;
  localparam int HDR_RESTART = 2;
  localparam int HDR_ONTIME = 3;

  import "DPI-C" function void car_model_reset();
  import "DPI-C" function int car_model_item(
    input  int hdr,
    input  int xi,
    input  int xq,
    input  int mod,
    input  int loop,
    input  int fstep,
    input  int gdelay,
    output int out_hdr,
    output int out_i,
    output int out_q,
    output int out_lock,
    output int out_track,
    output int out_slip,
    output int fb_sym,
    output int fb_err_i,
    output int fb_err_q,
    output int fb_track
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
  import "DPI-C" function void gen_phase_step(
    input int  ch,
    input real deg
  );
  import "DPI-C" function void gen_freq_step(
    input int  ch,
    input real dcps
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
    input int measure
  );
  import "DPI-C" function real gen_rms_deg(input int ch);
  import "DPI-C" function int gen_wrong(input int ch);
  import "DPI-C" function int gen_measured(input int ch);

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
  reg [N*32-1:0] ctl_car_fstep;
  reg [N*8-1:0] ctl_car_gdelay;
  wire car_vld;
  wire [12:0] car_hdr;
  wire [17:0] car_i;
  wire [17:0] car_q;
  wire car_lock;
  wire car_track;
  wire car_slip;
  wire car_fb_vld;
  wire [4:0] car_fb_ch;
  wire [7:0] car_fb_sym;
  wire [17:0] car_fb_err_i;
  wire [17:0] car_fb_err_q;
  wire car_fb_track;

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
      .ctl_car_fstep(ctl_car_fstep),
      .ctl_car_gdelay(ctl_car_gdelay),
      .car_vld(car_vld),
      .car_hdr(car_hdr),
      .car_i(car_i),
      .car_q(car_q),
      .car_lock(car_lock),
      .car_track(car_track),
      .car_slip(car_slip),
      .car_fb_vld(car_fb_vld),
      .car_fb_ch(car_fb_ch),
      .car_fb_sym(car_fb_sym),
      .car_fb_err_i(car_fb_err_i),
      .car_fb_err_q(car_fb_err_q),
      .car_fb_track(car_fb_track)
  );

  // expected outputs
  typedef struct {
    longint due;
    int hdr;
    int i;
    int q;
    int lock;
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
    int xi;
    int xq;
  } fb_t;
  out_t exp_out[$];
  fb_t exp_fb[$];

  // test state
  string test;
  int seed;
  longint cyc;
  longint max_cycles;
  int compared;
  int fb_compared;
  int prev_ch;
  bit active[N];
  bit next_ontime[N];
  longint last_on[N];
  longint last_item[N];
  int epoch[N];
  int sym_in[N];
  int issued[N];
  int sym_out[N];
  bit want_flush[N];
  bit want_restart[N];
  bit want_hitless[N];
  int hitless_at[N];
  int step_at[N];
  real step_cps[N];
  int phase_step_at;
  real phase_step_deg[N];
  int measure_lo[2];
  int measure_hi[2];
  bit track_seen[N];
  bit track_lost[N];
  int run_symbols;
  real limit_deg;
  bit random_sched;
  bit random_events;
  bit expect_no_lock;
  longint reset_at;
  int noise_at;
  int track_at_noise[N];
  int track_late[N];
  bit force_issue;
  int lost_out;
  int lost_fb;
  int lock_count[N];
  int idle_pct;

  task automatic fail(input string why);
    $display("TEST FAILED: %s", why);
    $fatal(1, "%s", why);
  endtask

  function automatic int mod_order(input int mod);
    return mod == 0 ? 2 : mod == 1 ? 4 : 8;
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
      sym_in[c] = 0;
      issued[c] = 0;
      sym_out[c] = 0;
      want_flush[c] = 1'b1;
      want_restart[c] = 1'b0;
      want_hitless[c] = 1'b0;
      hitless_at[c] = -1;
      step_at[c] = -1;
      step_cps[c] = 0.0;
      phase_step_deg[c] = 0.0;
      track_seen[c] = 1'b0;
      track_lost[c] = 1'b0;
      lock_count[c] = 0;
      track_at_noise[c] = 0;
      track_late[c] = 0;
    end
    phase_step_at = -1;
    limit_deg = 3.0;
    measure_lo[0] = -1;
    measure_hi[0] = -1;
    measure_lo[1] = -1;
    measure_hi[1] = -1;
    random_sched = 1'b1;
    random_events = 1'b0;
    expect_no_lock = 1'b0;
    reset_at = -1;
    noise_at = -1;
    force_issue = 1'b0;
    idle_pct = 10;
    ctl_sync = '0;
    ctl_sync_en = '0;

    if (test == "car_bitexact" || test == "car_reset") begin
      if (test == "car_reset") reset_at = 15000 + gen_rand(10000);
      run_symbols = test == "car_bitexact" ? 12000 : 3000;
      for (int c = 0; c < N; c++) begin
        mod = gen_rand(3);
        esn0 = 8.0 + gen_rand(25);
        freq = (gen_rand(2001) - 1000) * 2.0e-6;
        active[c] = 1'b1;
        gen_config(c, mod, esn0, gen_rand(360), freq);
        ctl_mod[c*2+:2] = mod[1:0];
        ctl_loop[c*32+:32] = {
          8'd0, 8'(16 + gen_rand(96)), 8'd0, 4'(5 + gen_rand(5)), 4'(3 + gen_rand(5))
        };
        ctl_car_fstep[c*32+:32] = 32'(gen_rand(85899346) - 42949673);
        ctl_car_gdelay[c*8+:8] = 8'(gen_rand(20));
        hitless_at[c] = 400 + gen_rand(2000);
      end
      idle_pct = 5;
      random_events = 1'b1;
    end else if (test == "car_loop8") begin
      run_symbols  = 4000;
      random_sched = 1'b0;
      for (int c = 0; c < 4 && c < N; c++) begin
        mod = c % 3;
        active[c] = 1'b1;
        gen_config(c, mod, 25.0, 40.0 * c + 10.0, 0.0002 * (c + 1) * ((c % 2) ? -1.0 : 1.0));
        ctl_mod[c*2+:2] = mod[1:0];
        ctl_loop[c*32+:32] = 32'h0040_8686;
        ctl_car_fstep[c*32+:32] = 0;
        ctl_car_gdelay[c*8+:8] = 0;
      end
      measure_lo[0] = 3000;
      measure_hi[0] = 4000;
    end else if (test == "car_track_bpsk" || test == "car_track_qpsk" || test == "car_track_8psk") begin
      run_symbols = 8000;
      mod = test == "car_track_bpsk" ? 0 : test == "car_track_qpsk" ? 1 : 2;
      for (int c = 0; c < N; c++) begin
        active[c] = 1'b1;
        freq = (0.0001 + 0.00005 * c) * ((c % 2) ? -1.0 : 1.0);
        gen_config(c, mod, 25.0, gen_rand(360), freq);
        ctl_mod[c*2+:2] = mod[1:0];
        ctl_loop[c*32+:32] = 32'h0040_8686;
        ctl_car_fstep[c*32+:32] = 0;
        ctl_car_gdelay[c*8+:8] = 0;
        phase_step_deg[c] = 0.6 * 180.0 / mod_order(mod) * ((c % 2) ? -1.0 : 1.0);
      end
      phase_step_at = 4000;
      measure_lo[0] = 3000;
      measure_hi[0] = 4000;
      measure_lo[1] = 7000;
      measure_hi[1] = 8000;
    end else if (test == "car_8psk_false_lock") begin
      // a residual of Rs/8 turns 8psk onto itself, so only the lock detector can refuse it
      run_symbols = 4000;
      expect_no_lock = 1'b1;
      for (int c = 0; c < N; c++) begin
        active[c] = 1'b1;
        freq = (0.125 + 0.0002 * c) * ((c % 2) ? -1.0 : 1.0);
        gen_config(c, 2, 20.0, gen_rand(360), freq);
        ctl_mod[c*2+:2] = 2'd2;
        ctl_loop[c*32+:32] = 32'h0040_8686;
        ctl_car_fstep[c*32+:32] = 0;
        ctl_car_gdelay[c*8+:8] = 0;
      end
    end else if (test == "car_gear") begin
      // locked at 25 dB, then noise alone from symbol 2000
      run_symbols = 5000;
      noise_at = 2000;
      for (int c = 0; c < N; c++) begin
        mod = c % 3;
        active[c] = 1'b1;
        gen_config(c, mod, 25.0, gen_rand(360), 0.0001);
        ctl_mod[c*2+:2] = mod[1:0];
        ctl_loop[c*32+:32] = 32'h0040_8686;
        ctl_car_fstep[c*32+:32] = 0;
        ctl_car_gdelay[c*8+:8] = 0;
      end
    end else if (test == "car_hitless") begin
      run_symbols = 5000;
      for (int c = 0; c < N; c++) begin
        mod = 1 + (c % 2);
        active[c] = 1'b1;
        gen_config(c, mod, 20.0, gen_rand(360), 0.0001);
        ctl_mod[c*2+:2] = mod[1:0];
        ctl_loop[c*32+:32] = 32'h0040_8686;
        ctl_car_fstep[c*32+:32] = ((c % 2) ? -32'sd42949673 : 32'sd42949673);
        ctl_car_gdelay[c*8+:8] = 8'(gen_rand(16));
        hitless_at[c] = 3000;
      end
      measure_lo[0] = 2900;
      measure_hi[0] = 3400;
      limit_deg = 5.3;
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
    int o_hdr, o_i, o_q, o_lock, o_track, o_slip, f_sym, f_ei, f_eq, f_track;
    int new_mod;
    logic [31:0] new_loop;
    logic [31:0] new_fstep;
    logic [7:0] new_gdelay;
    ontime = next_ontime[c];
    new_mod = int'(ctl_mod[c*2+:2]);
    new_loop = ctl_loop[c*32+:32];
    new_fstep = ctl_car_fstep[c*32+:32];
    new_gdelay = ctl_car_gdelay[c*8+:8];
    hdr = (c << 8) | (ontime << HDR_ONTIME);
    if (ontime && random_events && sym_in[c] > 0 && gen_rand(1500) == 0) begin
      // flushing recommit with a new modulation and loop setting
      want_flush[c] = 1'b1;
      new_mod = gen_rand(3);
      new_loop = {8'd0, 8'(16 + gen_rand(96)), 8'd0, 4'(5 + gen_rand(5)), 4'(3 + gen_rand(5))};
      ctl_mod[c*2+:2] <= new_mod[1:0];
      ctl_loop[c*32+:32] <= new_loop;
    end else if (ontime && random_events && sym_in[c] > 0 && gen_rand(1500) == 0) begin
      want_restart[c] = 1'b1;
    end
    if (ontime && want_flush[c]) begin
      want_flush[c] = 1'b0;
      epoch[c] = (epoch[c] + 1) % 16;
      hdr |= (1 << HDR_TOK) | (1 << HDR_FLUSH);
      sym_in[c] = 0;
    end else if (want_restart[c] && gen_rand(2) == 0) begin
      want_restart[c] = 1'b0;
      hdr |= (1 << HDR_FLUSH) | (1 << HDR_RESTART);
      sym_in[c] = 0;
    end else if (want_hitless[c] && (ontime || gen_rand(2) == 0)) begin
      // a hitless token on a mid item becomes active at the next on-time item
      want_hitless[c] = 1'b0;
      epoch[c] = (epoch[c] + 1) % 16;
      hdr |= (1 << HDR_TOK);
      if (random_events) begin
        // each hitless commit brings its own step and delay
        new_fstep  = 32'(gen_rand(85899346) - 42949673);
        new_gdelay = 8'(gen_rand(40));
        ctl_car_fstep[c*32+:32] <= new_fstep;
        ctl_car_gdelay[c*8+:8]  <= new_gdelay;
        hitless_at[c] = sym_in[c] + 300 + gen_rand(1500);
      end
      step_at[c] = sym_in[c] + int'(new_gdelay) + 1;
    end
    hdr |= epoch[c] << 4;
    if (ontime && sym_in[c] == step_at[c]) begin
      gen_freq_step(c, -$itor($signed(ctl_car_fstep[c*32+:32])) / 4294967296.0);
    end
    if (ontime && sym_in[c] == noise_at) gen_set_esn0(c, -20.0);
    if (ontime && sym_in[c] == phase_step_at) begin
      gen_phase_step(c, phase_step_deg[c]);
    end
    gen_item(c, ontime, xi, xq);
    eq_vld <= 1'b1;
    eq_hdr <= 13'(hdr);
    eq_i <= 18'(xi);
    eq_q <= 18'(xq);
    eq_mf_i <= 18'(gen_rand(262144));
    eq_mf_q <= 18'(gen_rand(262144));
    got = car_model_item(
        hdr,
        xi,
        xq,
        new_mod,
        int'(new_loop),
        int'(new_fstep),
        int'(new_gdelay),
        o_hdr,
        o_i,
        o_q,
        o_lock,
        o_track,
        o_slip,
        f_sym,
        f_ei,
        f_eq,
        f_track
    );
    if (got != ontime) fail("model output count differs from the on-time items");
    if (ontime) begin
      exp_out.push_back('{cyc + LATENCY, o_hdr, o_i, o_q, o_lock, o_track, o_slip});
      exp_fb.push_back('{cyc + FB_LATENCY, c, f_sym, f_ei, f_eq, f_track, xi, xq});
      last_on[c] = cyc;
      sym_in[c]++;
      issued[c]++;
      if (sym_in[c] == hitless_at[c]) want_hitless[c] = 1'b1;
    end
    last_item[c] = cyc;
    next_ontime[c] = !ontime;
    prev_ch = c;
  endtask

  function automatic bit eligible(input int c);
    if (!active[c] || c == prev_ch || issued[c] >= run_symbols && next_ontime[c]) return 1'b0;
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
      eq_vld <= 1'b0;
      eq_hdr <= 13'(gen_rand(8192));
      eq_i   <= 18'(gen_rand(262144));
      eq_q   <= 18'(gen_rand(262144));
      if (random_sched) begin
        cand = {};
        for (int c = 0; c < N; c++) if (eligible(c)) cand.push_back(c);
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
    if (!rst_n && (car_vld || car_fb_vld)) fail("output valid in reset");
    if (rst_n) begin
      if (exp_out.size() > 0 && exp_out[0].due < cyc - 1) fail("missing output symbol");
      if (exp_fb.size() > 0 && exp_fb[0].due < cyc - 1) fail("missing feedback");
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
            ) != e.q || int'(car_lock) != e.lock || int'(car_track) != e.track ||
                int'(car_slip) != e.slip) begin
          $display(
              "cycle %0d: got hdr %h i %0d q %0d lock %0d track %0d, expected hdr %h i %0d q %0d lock %0d track %0d",
              cyc, car_hdr, $signed(car_i), $signed(car_q), car_lock, car_track, e.hdr, e.i, e.q,
              e.lock, e.track);
          fail("output symbol differs from the reference model");
        end
        compared++;
        c = int'(car_hdr[12:8]);
        m = 0;
        for (int w = 0; w < 2; w++) begin
          if (sym_out[c] >= measure_lo[w] && sym_out[c] < measure_hi[w]) m = 1;
        end
        gen_check(c, $signed(car_i), $signed(car_q), m);
        if (car_track) track_seen[c] = 1'b1;
        if (car_lock) lock_count[c]++;
        if (noise_at >= 0 && sym_out[c] == noise_at - 1) track_at_noise[c] = car_track;
        if (noise_at >= 0 && sym_out[c] >= noise_at + 1000 && car_track) track_late[c]++;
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
            ) != f.eq || int'(car_fb_track) != f.track) begin
          $display(
              "cycle %0d: fb got ch %0d sym %0d err %0d %0d track %0d, expected ch %0d sym %0d err %0d %0d track %0d",
              cyc, car_fb_ch, car_fb_sym, $signed(car_fb_err_i), $signed(car_fb_err_q),
              car_fb_track, f.ch, f.sym, f.ei, f.eq, f.track);
          fail("feedback differs from the reference model");
        end
        fb_compared++;
        check_fb_frame(f);
      end
    end
  end

  // the input plus the returned error is the decided point in the equalizer
  // frame, so its modulus is the radius 8192
  task automatic check_fb_frame(input fb_t f);
    real pi, pq, mag, tol;
    if (f.xi > 60000 || f.xi < -60000 || f.xq > 60000 || f.xq < -60000) return;
    pi  = f.xi + $signed(car_fb_err_i);
    pq  = f.xq + $signed(car_fb_err_q);
    mag = $sqrt(pi * pi + pq * pq);
    // the rotation there and back keeps |c + js|^2 within 1e-4 of one, so the
    // bound grows with the input
    tol = 6.0 + 2.0e-4 * $sqrt(real'(f.xi) * f.xi + real'(f.xq) * f.xq);
    if (mag < 8192.0 - tol || mag > 8192.0 + tol) begin
      $display("x %0d %0d, error %0d %0d, modulus %0.1f", f.xi, f.xq, $signed(car_fb_err_i),
               $signed(car_fb_err_q), mag);
      fail("feedback error is not the decided point minus the input");
    end
  endtask

  // end of run and physical criteria
  task automatic finish_checks();
    int expected;
    expected = 0;
    for (int c = 0; c < N; c++) if (active[c]) expected += run_symbols;
    if (compared + lost_out != expected)
      fail($sformatf("compared %0d symbols, expected %0d", compared, expected - lost_out));
    if (fb_compared + lost_fb != expected) fail("feedback count");
    if (reset_at != -1 && lost_out == 0) fail("reset did not meet traffic");
    if (noise_at >= 0) begin
      for (int c = 0; c < N; c++) begin
        $display("channel %0d: tracking before the noise %0d, late tracking symbols %0d", c,
                 track_at_noise[c], track_late[c]);
        if (!track_at_noise[c]) fail($sformatf("channel %0d: not tracking at 25 dB", c));
        if (track_late[c] != 0) fail($sformatf("channel %0d: tracking on noise", c));
      end
    end
    if (expect_no_lock) begin
      for (int c = 0; c < N; c++) begin
        if (!active[c]) continue;
        $display("channel %0d: lock on %0d of %0d symbols", c, lock_count[c], run_symbols);
        if (lock_count[c] != 0)
          fail($sformatf("channel %0d: lock declared on a residual of Rs/8", c));
      end
    end
    if (measure_lo[0] >= 0) begin
      for (int c = 0; c < N; c++) begin
        if (!active[c]) continue;
        $display("channel %0d: measured %0d, wrong %0d, rms phase error %0.2f deg, tracking %0d",
                 c, gen_measured(c), gen_wrong(c), gen_rms_deg(c), track_seen[c]);
        if (gen_measured(c) == 0) fail("no symbol measured");
        if (gen_wrong(c) != 0) fail($sformatf("channel %0d: decisions slipped", c));
        if (gen_rms_deg(c) > limit_deg) fail($sformatf("channel %0d: phase error too large", c));
        if (!track_seen[c] || track_lost[c]) fail($sformatf("channel %0d: tracking not held", c));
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
    fb_compared = 0;
    lost_out = 0;
    lost_fb = 0;
    prev_ch = -1;
    eq_vld = 1'b0;
    eq_hdr = '0;
    eq_i = '0;
    eq_q = '0;
    eq_mf_i = '0;
    eq_mf_q = '0;
    ctl_mod = '0;
    ctl_loop = '0;
    ctl_car_fstep = '0;
    ctl_car_gdelay = '0;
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
        exp_out = {};
        exp_fb  = {};
        car_model_reset();
        prev_ch = -1;
        for (int c = 0; c < N; c++) begin
          want_flush[c] = 1'b1;
          want_restart[c] = 1'b0;
          want_hitless[c] = 1'b0;
          next_ontime[c] = 1'b1;
          sym_in[c] = 0;
        end
        #0.4 rst_n = 1'b1;
        force_issue = 1'b1;
        reset_at = -2;
      end
      begin
        bit done;
        done = exp_out.size() == 0 && exp_fb.size() == 0;
        for (int c = 0; c < N; c++) if (active[c] && issued[c] < run_symbols) done = 0;
        if (done && cyc > 20) begin
          finish_checks();
          $display("compared %0d symbols and %0d feedback words", compared, fb_compared);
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
