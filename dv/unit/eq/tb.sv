module tb;

  localparam int N = `MCD_NUM_CHANNELS;
  localparam int LATENCY = 13;
  localparam int FB_DEADLINE = 20;
  localparam int MIN_SPACING = 8;
  localparam longint WATCHDOG = 400000;

  import "DPI-C" function int eqm_init(
    input string name,
    input int seed,
    input int channels
  );
  import "DPI-C" function void eqm_ctl(
    input  int ch,
    output int eq,
    output int agc,
    output int hb,
    output int sps,
    output int mod
  );
  import "DPI-C" function int eqm_active(input int ch);
  import "DPI-C" function int eqm_next_ontime(input int ch);
  import "DPI-C" function int eqm_tag_faults_planned();
  import "DPI-C" function int eqm_twin(input int ch);
  import "DPI-C" function void eqm_item(
    input  int ch,
    output int hdr,
    output int mf_i,
    output int mf_q,
    output int exp_i,
    output int exp_q,
    output int exp_mf_i,
    output int exp_mf_q,
    output int fb_valid,
    output int fb_sym,
    output int fb_err_i,
    output int fb_err_q,
    output int fb_track,
    output int fb_rcnt,
    output int fb_send
  );
  import "DPI-C" function int eqm_final(
    input int observed_tag_faults,
    input int observed_drops
  );
  import "DPI-C" function int eqm_sched_busy();
  import "DPI-C" function int eqm_sched_gap();
  import "DPI-C" function int eqm_reset_cycle();
  import "DPI-C" function int eqm_fb_delay_max();
  import "DPI-C" function int eqm_next_cycle(input int ch);
  import "DPI-C" function void eqm_reset();
  import "DPI-C" function int eqm_id(input int ch);
  import "DPI-C" function int eqm_symbols(input int ch);
  import "DPI-C" function string eqm_message();

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic mf_vld;
  logic [12:0] mf_hdr;
  logic [17:0] mf_i;
  logic [17:0] mf_q;
  logic [N*32-1:0] ctl_eq;
  logic [N*32-1:0] ctl_agc;
  logic [N*3-1:0] ctl_hb;
  logic [N*20-1:0] ctl_sps;
  logic [N*2-1:0] ctl_mod;
  logic car_fb_vld;
  logic [4:0] car_fb_ch;
  logic [7:0] car_fb_sym;
  logic [17:0] car_fb_err_i;
  logic [17:0] car_fb_err_q;
  logic car_fb_track;
  logic [1:0] car_fb_rcnt;
  wire eq_vld;
  wire [12:0] eq_hdr;
  wire [17:0] eq_i;
  wire [17:0] eq_q;
  wire [17:0] eq_mf_i;
  wire [17:0] eq_mf_q;

  mcd_eq #(
      .NUM_CHANNELS(N)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .mf_vld(mf_vld),
      .mf_hdr(mf_hdr),
      .mf_i(mf_i),
      .mf_q(mf_q),
      .ctl_eq(ctl_eq),
      .ctl_agc(ctl_agc),
      .ctl_hb(ctl_hb),
      .ctl_sps(ctl_sps),
      .ctl_mod(ctl_mod),
      .car_fb_vld(car_fb_vld),
      .car_fb_ch(car_fb_ch),
      .car_fb_sym(car_fb_sym),
      .car_fb_err_i(car_fb_err_i),
      .car_fb_err_q(car_fb_err_q),
      .car_fb_track(car_fb_track),
      .car_fb_rcnt(car_fb_rcnt),
      .eq_vld(eq_vld),
      .eq_hdr(eq_hdr),
      .eq_i(eq_i),
      .eq_q(eq_q),
      .eq_mf_i(eq_mf_i),
      .eq_mf_q(eq_mf_q)
  );

  always #5 clk = ~clk;

  typedef struct {
    longint due;
    int model;
    int hdr;
    int y_i;
    int y_q;
    int x_i;
    int x_q;
    int fb_valid;
    int fb_send;
    int fb_sym;
    int fb_err_i;
    int fb_err_q;
    int fb_track;
    int fb_rcnt;
  } expect_t;

  typedef struct {
    longint due;
    longint deadline;
    int ch;
    int sym;
    int err_i;
    int err_q;
    int track;
    int rcnt;
  } fb_t;

  expect_t expected[$];
  fb_t fb_queue[$];
  int twin_queue[N][$];

  string test_name;
  int seed;
  int channels;
  longint cycle = 0;
  longint items_in = 0;
  longint items_out = 0;
  longint ontime_out = 0;
  longint fb_sent = 0;
  longint twin_checked = 0;
  longint items_flushed = 0;
  bit reset_done = 1'b0;
  longint last_item[N];
  longint last_ontime[N];
  int gap[N];
  int busy_percent;
  bit fb_late;
  int fb_delay_max;

  // slot of symbols 0 to 3 at stage 3, slot writes and flushes, by clock edge
  int early_slot[longint];
  int fb_write_slot[longint];
  int cma_write_slot[longint];
  int agc_write_edge[longint];
  int flush_edge[longint];

  task automatic fail(input string why);
    $display("TEST FAILED: %s", why);
    $fatal(1, "%s", why);
  endtask

  function automatic int sext18(input logic [17:0] v);
    return int'(signed'(v));
  endfunction

  // stimulus for the next cycle, respecting both holdoff rules
  task automatic drive_cycle();
    int pick;
    int order[N];
    int eq_word;
    int agc_word;
    int hb_word;
    int sps_word;
    int mod_word;
    expect_t e;

    for (int c = 0; c < N; c++) begin
      if (c < channels) begin
        eqm_ctl(c, eq_word, agc_word, hb_word, sps_word, mod_word);
        ctl_eq[eqm_id(c)*32+:32]  = eq_word;
        ctl_agc[eqm_id(c)*32+:32] = agc_word;
        ctl_hb[eqm_id(c)*3+:3]    = 3'(hb_word);
        ctl_sps[eqm_id(c)*20+:20] = 20'(sps_word);
        ctl_mod[eqm_id(c)*2+:2]   = 2'(mod_word);
      end
    end

    pick = -1;
    if ($urandom_range(99) < busy_percent) begin
      for (int c = 0; c < N; c++) order[c] = c;
      order.shuffle();
      foreach (order[k]) begin
        int c = order[k];
        if (c >= channels || eqm_active(c) == 0) continue;
        if (eqm_next_cycle(c) >= 0) begin
          if (cycle + 1 > eqm_next_cycle(c))
            fail($sformatf("channel %0d missed its entry cycle %0d", c, eqm_next_cycle(c)));
          if (cycle + 1 < eqm_next_cycle(c)) continue;
          pick = c;
          break;
        end
        if (cycle + 1 - last_item[c] < gap[c]) continue;
        if (eqm_next_ontime(c) != 0 && cycle + 1 - last_ontime[c] < MIN_SPACING) continue;
        pick = c;
        break;
      end
    end

    if (pick < 0) begin
      mf_vld = 1'b0;
      mf_hdr = 13'($urandom);
      mf_i   = 18'($urandom);
      mf_q   = 18'($urandom);
      return;
    end

    begin
      int hdr, in_i, in_q;
      eqm_item(pick, hdr, in_i, in_q, e.y_i, e.y_q, e.x_i, e.x_q, e.fb_valid, e.fb_sym, e.fb_err_i,
               e.fb_err_q, e.fb_track, e.fb_rcnt, e.fb_send);
      e.hdr   = hdr;
      e.model = pick;
      e.due   = cycle + LATENCY;
      expected.push_back(e);
      mf_vld = 1'b1;
      mf_hdr = 13'(hdr);
      mf_i = 18'(in_i);
      mf_q = 18'(in_q);
      last_item[pick] = cycle + 1;
      if (hdr[3]) last_ontime[pick] = cycle + 1;
      if (e.fb_valid != 0) begin
        if (e.fb_sym < 4) early_slot[cycle+4] = e.fb_sym;
        cma_write_slot[cycle+18] = e.fb_sym & 3;
        agc_write_edge[cycle+6]  = 1;
      end
      if (hdr[1]) flush_edge[cycle+1] = 1;
      items_in++;
    end
  endtask

  // feedback from the carrier stand-in, in order and at most one per cycle
  task automatic drive_feedback();
    car_fb_vld = 1'b0;
    car_fb_ch = 5'($urandom);
    car_fb_sym = 8'($urandom);
    car_fb_err_i = 18'($urandom);
    car_fb_err_q = 18'($urandom);
    car_fb_track = 1'($urandom);
    car_fb_rcnt = 2'($urandom);
    if (fb_queue.size() > 0 && fb_queue[0].due <= cycle) begin
      fb_t f = fb_queue.pop_front();
      if (cycle > f.deadline)
        fail($sformatf("feedback of channel %0d symbol %0d past its deadline", f.ch, f.sym));
      car_fb_vld = 1'b1;
      car_fb_ch = 5'(f.ch);
      car_fb_sym = 8'(f.sym);
      car_fb_err_i = 18'(f.err_i);
      car_fb_err_q = 18'(f.err_q);
      car_fb_track = 1'(f.track);
      car_fb_rcnt = 2'(f.rcnt);
      fb_write_slot[cycle+2] = f.sym & 3;
      fb_sent++;
    end
  endtask

  // compare every output item with the model
  task automatic check_outputs();
    if (expected.size() > 0 && expected[0].due == cycle) begin
      expect_t e = expected.pop_front();
      int ch = (e.hdr >> 8) & 31;
      if (!eq_vld) fail($sformatf("no output at cycle %0d for channel %0d", cycle, ch));
      if (eq_hdr != 13'(e.hdr))
        fail($sformatf("header %h, expected %h at cycle %0d", eq_hdr, 13'(e.hdr), cycle));
      if (sext18(eq_i) != e.y_i || sext18(eq_q) != e.y_q)
        fail($sformatf(
             "channel %0d eq %0d %0d, expected %0d %0d (item %0d)",
             ch,
             sext18(
                 eq_i
             ),
             sext18(
                 eq_q
             ),
             e.y_i,
             e.y_q,
             items_out
             ));
      if (sext18(eq_mf_i) != e.x_i || sext18(eq_mf_q) != e.x_q)
        fail($sformatf(
             "channel %0d eq_mf %0d %0d, expected %0d %0d (item %0d)",
             ch,
             sext18(
                 eq_mf_i
             ),
             sext18(
                 eq_mf_q
             ),
             e.x_i,
             e.x_q,
             items_out
             ));
      items_out++;
      if (e.fb_valid != 0) begin
        ontime_out++;
        if (e.fb_send != 0) begin
          fb_t f;
          if (fb_delay_max >= 0) f.due = cycle + $urandom_range(0, fb_delay_max);
          else f.due = fb_late ? cycle + FB_DEADLINE : cycle + $urandom_range(0, 12);
          f.deadline = cycle + FB_DEADLINE;
          f.ch = ch;
          f.sym = e.fb_sym;
          f.err_i = e.fb_err_i;
          f.err_q = e.fb_err_q;
          f.track = e.fb_track;
          f.rcnt = e.fb_rcnt;
          fb_queue.push_back(f);
        end
      end
      check_twin(e.model, sext18(eq_i), sext18(eq_q));
    end else if (eq_vld) begin
      fail($sformatf("unexpected output at cycle %0d", cycle));
    end
  endtask

  // a channel fed with the same stimulus as another must give the same output
  task automatic check_twin(input int ch, input int y_i, input int y_q);
    int word = (y_q << 18) | (y_i & 32'h3FFFF);
    int other;
    for (int c = 0; c < channels; c++) begin
      if (eqm_twin(c) == ch || (eqm_twin(ch) == c && c != ch)) begin
        other = c;
        if (twin_queue[other].size() > 0) begin
          int prev = twin_queue[other].pop_front();
          if (prev != word)
            fail($sformatf("channels %0d and %0d differ under different schedules", ch, other));
          twin_checked++;
        end else begin
          twin_queue[ch].push_back(word);
        end
      end
    end
  endtask

  // reset in mid-traffic: items in flight are lost, every channel comes back
  // with an enabling commit in the first cycle after the reset
  task automatic reset_in_traffic();
    rst_n = 1'b0;
    mf_vld = 1'b0;
    car_fb_vld = 1'b0;
    #1;
    if (eq_vld) fail("output valid during reset");
    items_flushed += expected.size();
    expected.delete();
    fb_queue.delete();
    for (int c = 0; c < N; c++) twin_queue[c].delete();
    repeat (3) begin
      @(negedge clk);
      cycle++;
      if (eq_vld) fail("output valid during reset");
    end
    eqm_reset();
    rst_n = 1'b1;
    for (int c = 0; c < N; c++) begin
      last_item[c]   = -100;
      last_ontime[c] = -100;
    end
    reset_done = 1'b1;
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "eq_bitexact";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    channels = eqm_init(test_name, seed, N);
    if (channels <= 0) begin
      $display("TEST FAILED: unknown test %s", test_name);
      $fatal(1, "unknown test");
    end
    if (test_name == "eq_fb_tag") u_dut.u_mcd_eq_chk.fb_tag_fatal = 1'b0;
    busy_percent = eqm_sched_busy() >= 0 ? eqm_sched_busy() : $urandom_range(75, 100);
    fb_late = 1'($urandom_range(0, 1));
    fb_delay_max = eqm_fb_delay_max();
    for (int c = 0; c < N; c++) begin
      last_item[c] = -100;
      last_ontime[c] = -100;
      gap[c] = eqm_sched_gap() >= 0 ? eqm_sched_gap() : $urandom_range(2, 5);
    end
    $display("test %s seed %0d channels %0d load %0d%% feedback at the deadline %0d", test_name,
             seed, channels, busy_percent, fb_late);

    mf_vld = 1'b0;
    mf_hdr = '0;
    mf_i = '0;
    mf_q = '0;
    ctl_eq = '0;
    ctl_agc = '0;
    ctl_hb = '0;
    ctl_sps = '0;
    ctl_mod = '0;
    car_fb_vld = 1'b0;
    car_fb_ch = '0;
    car_fb_sym = '0;
    car_fb_err_i = '0;
    car_fb_err_q = '0;
    car_fb_track = 1'b0;
    car_fb_rcnt = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // inputs change on the falling edge, outputs are checked there too
    forever begin
      @(negedge clk);
      cycle++;
      if (cycle > WATCHDOG) begin
        for (int c = 0; c < channels; c++)
        $display("channel %0d: %0d symbols, active %0d", c, eqm_symbols(c), eqm_active(c));
        fail($sformatf(
             "watchdog expired, %0d items and %0d feedbacks pending, next due %0d",
             expected.size(),
             fb_queue.size(),
             expected.size() > 0 ? expected[0].due : -1
             ));
      end
      if (cycle == eqm_reset_cycle()) reset_in_traffic();
      check_outputs();
      drive_cycle();
      drive_feedback();
      if (expected.size() == 0 && fb_queue.size() == 0) begin
        automatic int any = 0;
        for (int c = 0; c < channels; c++) any |= eqm_active(c);
        if (any == 0) break;
      end
    end

    mf_vld = 1'b0;
    repeat (LATENCY + 4) begin
      @(negedge clk);
      if (eq_vld) fail("output after the last item");
    end

    $display("items %0d in, %0d out, %0d symbols, %0d feedbacks, %0d twin checks, %0d cycles",
             items_in, items_out, ontime_out, fb_sent, twin_checked, cycle);
    $display("feedback tag faults reported by the checker: %0d", u_dut.u_mcd_eq_chk.fb_tag_errors);
    if (items_out + items_flushed != items_in) fail("items lost");
    if (eqm_final(
            int'(u_dut.u_mcd_eq_chk.fb_tag_errors), int'(u_dut.u_mcd_eq_chk.fb_drops)
        ) == 0)
      fail(eqm_message());
    if (test_name == "eq_bitexact" && channels > 5 && twin_checked == 0)
      fail("twin channels not compared");
    if (eqm_reset_cycle() > 0 && !reset_done) fail("reset not exercised");
    if (test_name == "eq_flush_random") begin
      int fb_met = 0, cma_met = 0, agc_met = 0;
      foreach (early_slot[t]) begin
        if (fb_write_slot.exists(t) && fb_write_slot[t] == early_slot[t]) fb_met++;
        if (cma_write_slot.exists(t) && cma_write_slot[t] == early_slot[t]) cma_met++;
      end
      foreach (flush_edge[t]) if (agc_write_edge.exists(t)) agc_met++;
      $display("symbols 0 to 3 whose slot is written at their stage 3: feedback %0d, cma %0d",
               fb_met, cma_met);
      $display("flushing items that enter in the cycle of an agc error write: %0d", agc_met);
      if (fb_met + cma_met == 0) fail("no slot write met symbols 0 to 3 at stage 3");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
