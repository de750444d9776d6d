`timescale 1ns / 1ps

module tb;

  localparam int N = `MCD_NUM_CHANNELS;
  localparam int LATENCY = 12;
  localparam int MER_LATENCY = 14;
  localparam int SPACING = 8;
  localparam int BLOCK = 1024;
  localparam int HDR_TOK = 0;
  localparam int HDR_FLUSH = 1;
  localparam int HDR_RESTART = 2;
  localparam int HDR_ONTIME = 3;

  import "DPI-C" function void demap_model_reset();
  import "DPI-C" function int demap_model_item(
    input  int  hdr,
    input  int  yi,
    input  int  yq,
    input  int  mod,
    output int  mer_vld,
    output int  mer,
    output real dmer
  );
  import "DPI-C" function void dg_seed(input int seed);
  import "DPI-C" function int dg_rand(input int bound);
  import "DPI-C" function void dg_symbol(
    input  int  mod,
    input  real amp,
    input  real esn0_db,
    output int  yi,
    output int  yq
  );
  import "DPI-C" function void dg_symbol_label(
    input  int  mod,
    input  real amp,
    input  real esn0_db,
    input  int  label,
    output int  yi,
    output int  yq
  );

  reg clk = 1'b0;
  reg rst_n = 1'b1;
  always #1.25 clk = ~clk;

  reg car_vld;
  reg [12:0] car_hdr;
  reg [17:0] car_i;
  reg [17:0] car_q;
  reg car_lock;
  reg car_carlock;
  reg car_track;
  reg car_slip;
  reg [N*2-1:0] ctl_mod;
  wire demap_vld;
  wire [12:0] demap_hdr;
  wire [17:0] demap_llr;
  wire demap_lock;
  wire demap_carlock;
  wire demap_track;
  wire demap_slip;
  wire demap_mer_vld;
  wire [4:0] demap_mer_ch;
  wire [15:0] demap_mer;

  mcd_demap #(
      .NUM_CHANNELS(N)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .car_vld(car_vld),
      .car_hdr(car_hdr),
      .car_i(car_i),
      .car_q(car_q),
      .car_lock(car_lock),
      .car_carlock(car_carlock),
      .car_track(car_track),
      .car_slip(car_slip),
      .ctl_mod(ctl_mod),
      .demap_vld(demap_vld),
      .demap_hdr(demap_hdr),
      .demap_llr(demap_llr),
      .demap_lock(demap_lock),
      .demap_carlock(demap_carlock),
      .demap_track(demap_track),
      .demap_slip(demap_slip),
      .demap_mer_vld(demap_mer_vld),
      .demap_mer_ch(demap_mer_ch),
      .demap_mer(demap_mer)
  );

  typedef struct {
    longint due;
    int hdr;
    int llr;
    int flags;
    int mod;
    int label;
    int block;
  } out_t;
  typedef struct {
    longint due;
    int ch;
    int mer;
    real dmer;
  } mer_t;
  out_t exp_out[$];
  mer_t exp_mer[$];

  string test;
  int seed;
  longint cyc;
  longint max_cycles;
  int compared;
  int mer_compared;
  int prev_ch;
  longint last_on[N];
  int issued[N];
  int epoch[N];
  int mod_of[N];
  real esn0_of[N];
  real amp_of[N];
  bit want_flush[N];
  int run_symbols;
  bit random_events;
  bit check_mer;
  bit check_labels;
  bit check_scale;
  real worst_mer_diff;
  longint reset_at;
  bit force_issue;
  int lost_out;
  int bit_errors;
  int bits_checked;
  real llr_sum;
  int llr_count;

  task automatic fail(input string why);
    $display("TEST FAILED: %s", why);
    $fatal(1, "%s", why);
  endtask

  task automatic setup();
    random_events = 1'b0;
    check_mer = 1'b0;
    reset_at = -1;
    force_issue = 1'b0;
    lost_out = 0;
    check_labels = 1'b0;
    check_scale = 1'b0;
    worst_mer_diff = 0.0;
    bit_errors = 0;
    bits_checked = 0;
    llr_sum = 0.0;
    llr_count = 0;
    for (int c = 0; c < N; c++) begin
      last_on[c] = -100;
      issued[c] = 0;
      epoch[c] = 0;
      want_flush[c] = 1'b1;
    end
    if (test == "demap_bitexact" || test == "demap_reset") begin
      if (test == "demap_reset") reset_at = 5000 + dg_rand(10000);
      run_symbols   = 8 * BLOCK + 300;
      random_events = 1'b1;
      for (int c = 0; c < N; c++) begin
        mod_of[c]  = dg_rand(3);
        esn0_of[c] = 0.0 + dg_rand(36);
        amp_of[c]  = 2000.0 + dg_rand(20000);
      end
    end else if (test == "demap_mer") begin
      run_symbols = 4 * BLOCK;
      check_mer   = 1'b1;
      for (int c = 0; c < N; c++) begin
        mod_of[c]  = c % 3;
        esn0_of[c] = 20.0;
        amp_of[c]  = 8192.0;
      end
    end else if (test == "demap_labels") begin
      run_symbols  = 2 * BLOCK;
      check_labels = 1'b1;
      for (int c = 0; c < N; c++) begin
        mod_of[c]  = c % 3;
        esn0_of[c] = 22.0;
        amp_of[c]  = 3000.0 + 1000.0 * c;
      end
    end else if (test == "demap_scale") begin
      run_symbols = 3 * BLOCK;
      check_scale = 1'b1;
      for (int c = 0; c < N; c++) begin
        mod_of[c]  = 0;
        esn0_of[c] = 6.0;
        amp_of[c]  = (c % 2) ? 4096.0 : 8192.0;
      end
    end else begin
      fail($sformatf("unknown test %s", test));
    end
    for (int c = 0; c < N; c++) ctl_mod[c*2+:2] = mod_of[c][1:0];
    max_cycles = 64'(run_symbols) * (N + SPACING) * 2 + 2000;
  endtask

  task automatic issue(input int c);
    int yi, yq;
    int hdr;
    int llr;
    int mv, mer;
    real dmer;
    int  flags;
    int  mod_now;
    int  label;
    label = -1;
    mod_now = mod_of[c];
    hdr = (c << 8) | (1 << HDR_ONTIME);
    if (random_events && issued[c] > 0 && dg_rand(4000) == 0) begin
      want_flush[c] = 1'b1;
      mod_of[c] = dg_rand(3);
      mod_now = mod_of[c];
      ctl_mod[c*2+:2] <= mod_now[1:0];
    end
    if (want_flush[c]) begin
      want_flush[c] = 1'b0;
      epoch[c] = (epoch[c] + 1) % 16;
      hdr |= (1 << HDR_TOK) | (1 << HDR_FLUSH);
    end else if (random_events && dg_rand(4000) == 0) begin
      hdr |= (1 << HDR_FLUSH) | (1 << HDR_RESTART);
    end else if (random_events && dg_rand(3000) == 0) begin
      epoch[c] = (epoch[c] + 1) % 16;
      hdr |= (1 << HDR_TOK);
    end
    hdr |= epoch[c] << 4;
    if (random_events && dg_rand(50) == 0) begin
      yi = dg_rand(262144) - 131072;
      yq = dg_rand(262144) - 131072;
    end else begin
      label = dg_rand(8);
      dg_symbol_label(mod_now, amp_of[c], esn0_of[c], label, yi, yq);
    end
    flags = dg_rand(16);
    car_vld <= 1'b1;
    car_hdr <= 13'(hdr);
    car_i <= 18'(yi);
    car_q <= 18'(yq);
    car_lock <= flags[0];
    car_track <= flags[1];
    car_slip <= flags[2];
    car_carlock <= flags[3];
    llr = demap_model_item(hdr, yi, yq, mod_now, mv, mer, dmer);
    exp_out.push_back('{cyc + LATENCY, hdr, llr, flags, mod_now, label, issued[c] / BLOCK});
    if (mv) exp_mer.push_back('{cyc + MER_LATENCY, c, mer, dmer});
    last_on[c] = cyc;
    issued[c]++;
    prev_ch = c;
  endtask

  // llr signs against the gray labels, and the llr scale against 4 Es/N0 for bpsk
  task automatic check_soft(input out_t e);
    int nbits;
    int llr;
    int b;
    nbits = e.mod == 0 ? 1 : e.mod == 1 ? 2 : 3;
    for (int k = 0; k < 3; k++) begin
      llr = int'($signed(demap_llr[6*k+:6]));
      if (k >= nbits) begin
        if (llr != 0) fail("unused llr not zero");
        continue;
      end
      b = (e.label >> k) & 1;
      if (check_labels) begin
        bits_checked++;
        if (llr == 0 || (llr > 0) != (b == 0)) bit_errors++;
      end
      if (check_scale && e.block >= 1) begin
        llr_sum += b ? -llr : llr;
        llr_count++;
      end
    end
  endtask

  function automatic bit eligible(input int c);
    return c != prev_ch && issued[c] < run_symbols && cyc - last_on[c] >= SPACING;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) car_vld <= 1'b0;
    if (rst_n) begin
      int cand[$];
      cyc <= cyc + 1;
      if (!car_vld) prev_ch = -1;
      car_vld <= 1'b0;
      car_hdr <= 13'(dg_rand(8192));
      car_i   <= 18'(dg_rand(262144));
      car_q   <= 18'(dg_rand(262144));
      cand = {};
      for (int c = 0; c < N; c++) if (eligible(c)) cand.push_back(c);
      if (cand.size() > 0 && (dg_rand(100) >= 5 || force_issue)) begin
        force_issue = 1'b0;
        issue(cand[dg_rand(cand.size())]);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n && (demap_vld || demap_mer_vld)) fail("output valid in reset");
    if (rst_n) begin
      if (exp_out.size() > 0 && exp_out[0].due < cyc - 1) fail("missing output item");
      if (exp_mer.size() > 0 && exp_mer[0].due < cyc - 1) fail("missing mer report");
      if (demap_vld) begin
        out_t e;
        if (exp_out.size() == 0) fail("unexpected output item");
        e = exp_out.pop_front();
        if (e.due != cyc - 1) fail("output latency");
        if (int'(demap_hdr) != e.hdr || int'(demap_llr) != e.llr ||
            int'({demap_carlock, demap_slip, demap_track, demap_lock}) != e.flags) begin
          $display("cycle %0d: got hdr %h llr %h flags %0d, expected hdr %h llr %h flags %0d", cyc,
                   demap_hdr, demap_llr, {demap_carlock, demap_slip, demap_track, demap_lock},
                   e.hdr, e.llr, e.flags);
          fail("output item differs from the reference model");
        end
        compared++;
        if (e.label >= 0) check_soft(e);
      end
      if (demap_mer_vld) begin
        mer_t m;
        real  got;
        if (exp_mer.size() == 0) fail("unexpected mer report");
        m = exp_mer.pop_front();
        if (m.due != cyc - 1) fail("mer latency");
        if (int'(demap_mer_ch) != m.ch || int'(demap_mer) != m.mer) begin
          $display("cycle %0d: got mer ch %0d %0d, expected ch %0d %0d", cyc, demap_mer_ch,
                   demap_mer, m.ch, m.mer);
          fail("mer differs from the reference model");
        end
        got = demap_mer / 256.0;
        if (check_mer) begin
          $display("channel %0d: mer %0.3f dB, double precision %0.3f dB", m.ch, got, m.dmer);
          if (got - m.dmer > worst_mer_diff) worst_mer_diff = got - m.dmer;
          if (m.dmer - got > worst_mer_diff) worst_mer_diff = m.dmer - got;
          if (got - m.dmer > 0.3 || m.dmer - got > 0.3)
            fail("mer more than 0.3 dB from double precision");
          if (got < 19.25 || got > 20.75)
            fail("mer more than 0.75 dB from the Es/N0 of the stimulus");
        end
        mer_compared++;
      end
    end
  end

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "demap_bitexact";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    dg_seed(seed);
    demap_model_reset();
    cyc = 0;
    compared = 0;
    mer_compared = 0;
    prev_ch = -1;
    car_vld = 1'b0;
    car_hdr = '0;
    car_i = '0;
    car_q = '0;
    car_lock = 1'b0;
    car_track = 1'b0;
    car_slip = 1'b0;
    car_carlock = 1'b0;
    ctl_mod = '0;
    setup();
    #0.1 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    while (cyc < max_cycles) begin
      bit done;
      @(posedge clk);
      if (cyc == reset_at) begin
        // reset in mid-traffic, then traffic again from the first cycle after it
        #0.4 rst_n = 1'b0;
        repeat (2 + dg_rand(8)) @(posedge clk);
        lost_out += exp_out.size();
        exp_out = {};
        exp_mer = {};
        demap_model_reset();
        prev_ch = -1;
        for (int c = 0; c < N; c++) want_flush[c] = 1'b1;
        #0.4 rst_n = 1'b1;
        force_issue = 1'b1;
        reset_at = -2;
      end
      done = exp_out.size() == 0 && exp_mer.size() == 0;
      for (int c = 0; c < N; c++) if (issued[c] < run_symbols) done = 0;
      if (done && cyc > 20) break;
    end
    if (cyc >= max_cycles) fail("watchdog: run did not complete");
    if (compared + lost_out != N * run_symbols) fail("symbol count");
    if (reset_at != -1 && lost_out == 0) fail("reset did not meet traffic");
    if (check_mer && mer_compared != N * (run_symbols / BLOCK)) fail("mer report count");
    if (!check_mer && mer_compared == 0) fail("no mer report");
    if (check_labels) begin
      $display("%0d of %0d bits wrong by the llr sign", bit_errors, bits_checked);
      if (bits_checked == 0 || bit_errors != 0) fail("llr signs do not follow the gray labels");
    end
    if (check_scale) begin
      real mean;
      real expect_mean;
      expect_mean = 4.0 * (10.0 ** (6.0 / 10.0));
      mean = llr_count ? llr_sum / llr_count : 0.0;
      $display("mean bpsk llr %0.2f over %0d bits, expected %0.2f", mean, llr_count, expect_mean);
      if (llr_count == 0 || mean < 0.92 * expect_mean || mean > 1.08 * expect_mean)
        fail("llr scale differs from 4 Es/N0");
    end
    $display("compared %0d items and %0d mer reports, worst mer difference %0.3f dB", compared,
             mer_compared, worst_mer_diff);
    $display("TEST PASSED");
    $finish;
  end

endmodule
