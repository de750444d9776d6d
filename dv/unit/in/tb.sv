`timescale 1ns / 1ps

module tb;

  localparam integer LATENCY = 3;
  localparam longint WATCHDOG = 1_000_000;

  import "DPI-C" function void in_ref(
    input  int in_i,
    input  int in_q,
    input  int dc_i,
    input  int dc_q,
    input  int gain,
    input  int phase,
    output int out_i,
    output int out_q
  );

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  logic s_axis_tvalid = 1'b0;
  logic s_axis_tready;
  logic [31:0] s_axis_tdata = '0;
  logic [0:0] s_axis_tuser = '0;
  logic [15:0] ctl_ic_dc_i = '0;
  logic [15:0] ctl_ic_dc_q = '0;
  logic [15:0] ctl_ic_gain = '0;
  logic [15:0] ctl_ic_phase = '0;
  logic ctl_ic_commit = 1'b0;
  logic in_vld;
  logic [15:0] in_i;
  logic [15:0] in_q;
  logic [47:0] in_idx;
  logic in_ovr;
  logic in_ic_done;

  mcd_in u_in (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tuser(s_axis_tuser),
      .ctl_ic_dc_i(ctl_ic_dc_i),
      .ctl_ic_dc_q(ctl_ic_dc_q),
      .ctl_ic_gain(ctl_ic_gain),
      .ctl_ic_phase(ctl_ic_phase),
      .ctl_ic_commit(ctl_ic_commit),
      .in_vld(in_vld),
      .in_i(in_i),
      .in_q(in_q),
      .in_idx(in_idx),
      .in_ovr(in_ovr),
      .in_ic_done(in_ic_done)
  );

  // random numbers
  int unsigned rng_state = 32'h1234_5678;

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int rnd_range(int lo, int hi);
    return lo + int'(rnd() % (hi - lo + 1));
  endfunction

  function automatic bit chance(int percent);
    return (rnd() % 100) < percent;
  endfunction

  string test_name;

  task automatic fail(string why);
    $display("TEST FAILED: %s (cycle %0d)", why, cycle);
    $fatal(1, "%s", why);
  endtask

  initial begin
    #(2 * WATCHDOG);
    fail("watchdog");
  end

  // reference state, written from the unit section
  typedef struct {
    longint cyc;
    longint idx;
    int i;
    int q;
    bit ovr;
    bit done;
  } sample_t;

  sample_t expected[$];
  int ref_dc_i = 0;
  int ref_dc_q = 0;
  int ref_gain = 16'h4000;
  int ref_phase = 0;
  bit ref_pending = 0;
  longint ref_idx = 0;
  int checked = 0;
  int ovr_seen = 0;
  int done_seen = 0;

  function automatic int sx16(logic [15:0] v);
    return int'($signed(v));
  endfunction

  // ready rises on the first edge after the release
  bit ready_ref = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ready_ref <= 1'b0;
    else ready_ref <= 1'b1;
  end

  task automatic check_outputs();
    if (s_axis_tready !== ready_ref) fail("tready differs from the reset state");
    if (!in_vld && (in_ovr || in_ic_done)) fail("flag without in_vld");
    if (expected.size() > 0 && expected[0].cyc < cycle) fail("sample missing on in_vld");
    if (in_vld) begin
      sample_t e;
      if (expected.size() == 0) fail("unexpected in_vld");
      e = expected.pop_front();
      if (e.cyc != cycle) fail($sformatf("sample at cycle %0d, expected %0d", cycle, e.cyc));
      if (in_idx != 48'(e.idx)) fail($sformatf("index %0d, expected %0d", in_idx, e.idx));
      if (sx16(in_i) != e.i || sx16(in_q) != e.q)
        fail($sformatf(
             "sample %0d: %0d %0d, expected %0d %0d", e.idx, sx16(in_i), sx16(in_q), e.i, e.q));
      if (in_ovr != e.ovr) fail($sformatf("in_ovr %0d on sample %0d", in_ovr, e.idx));
      if (in_ic_done != e.done) fail($sformatf("in_ic_done %0d on sample %0d", in_ic_done, e.idx));
      checked++;
      if (in_ovr) ovr_seen++;
      if (in_ic_done) done_seen++;
    end
  endtask

  // one cycle of stimulus; coefficient inputs carry junk outside a commit
  int valid_percent = 100;
  int ovr_percent = 10;
  int extreme_percent = 10;

  function automatic int sample_part();
    if (chance(extreme_percent)) return chance(50) ? 32767 : -32768;
    return rnd_range(-32768, 32767);
  endfunction

  function automatic int coefficient(int kind);
    int pick = rnd_range(0, 9);
    if (pick == 0) return 32767;
    if (pick == 1) return -32768;
    case (kind)
      0: return rnd_range(-2000, 2000);
      1: return rnd_range(-32768, 32767);
      2: return 16'h4000 + rnd_range(-4000, 4000);
      default: return rnd_range(-3000, 3000);
    endcase
  endfunction

  bit release_reset = 0;

  task automatic step(bit valid, bit commit);
    int i, q, oi, oq;
    bit accept;
    @(negedge clk);
    check_outputs();
    if (release_reset) begin
      rst_n = 1'b1;
      release_reset = 0;
    end
    i = sample_part();
    q = sample_part();
    s_axis_tvalid = valid;
    s_axis_tdata = {16'(q), 16'(i)};
    s_axis_tuser = chance(ovr_percent);
    ctl_ic_commit = commit;
    ctl_ic_dc_i = 16'(coefficient(0));
    ctl_ic_dc_q = 16'(coefficient(chance(10) ? 1 : 0));
    ctl_ic_gain = 16'(coefficient(chance(10) ? 1 : 2));
    ctl_ic_phase = 16'(coefficient(chance(10) ? 1 : 3));
    accept = valid && ready_ref;
    if (commit && rst_n) begin
      ref_dc_i = sx16(ctl_ic_dc_i);
      ref_dc_q = sx16(ctl_ic_dc_q);
      ref_gain = sx16(ctl_ic_gain);
      ref_phase = sx16(ctl_ic_phase);
      ref_pending = 1;
    end
    if (accept) begin
      in_ref(i, q, ref_dc_i, ref_dc_q, ref_gain, ref_phase, oi, oq);
      expected.push_back('{cycle + LATENCY, ref_idx, oi, oq, s_axis_tuser[0], ref_pending});
      ref_idx++;
      ref_pending = 0;
    end
  endtask

  task automatic run(int cycles, int commit_percent = 0);
    repeat (cycles) step(chance(valid_percent), chance(commit_percent));
  endtask

  task automatic drain();
    repeat (LATENCY + 2) step(0, 0);
    if (expected.size() != 0) fail("samples left at the end");
  endtask

  task automatic ref_reset();
    expected.delete();
    ref_dc_i = 0;
    ref_dc_q = 0;
    ref_gain = 16'h4000;
    ref_phase = 0;
    ref_pending = 0;
    ref_idx = 0;
  endtask

  // reset asserted between clock edges in mid-traffic
  task automatic reset_mid_traffic(int hold);
    @(posedge clk);
    #0.3;
    rst_n = 1'b0;
    ref_reset();
    #0.2;
    if (s_axis_tready !== 1'b0) fail("tready high during reset");
    repeat (hold) begin
      step(1, chance(50));
      if (in_vld) fail("in_vld during reset");
    end
    release_reset = 1;
  endtask

  task automatic test_index();
    valid_percent = 60;
    run(20000);
    valid_percent = 100;
    run(2000);
  endtask

  task automatic test_gaps();
    for (int p = 0; p < 40; p++) begin
      int burst = rnd_range(1, 50);
      int gap = rnd_range(0, 3) == 0 ? rnd_range(100, 1000) : rnd_range(1, 20);
      repeat (burst) step(1, 0);
      repeat (gap) step(0, 0);
    end
    for (int n = 0; n < 2000; n++) step(n % 2 == 0, 0);
    for (int n = 0; n < 2000; n++) step(n % 3 != 0, 0);
  endtask

  task automatic test_ovr();
    ovr_percent   = 30;
    valid_percent = 70;
    run(20000);
    if (ovr_seen == 0) fail("no overrange sample seen");
  endtask

  task automatic test_corr();
    extreme_percent = 20;
    for (int p = 0; p < 200; p++) begin
      valid_percent = chance(50) ? 100 : rnd_range(30, 90);
      step(chance(valid_percent), 1);
      run(rnd_range(20, 300));
    end
  endtask

  // a commit in a cycle with a sample, in idle cycles, back to back, and in
  // every cycle of a stretch
  task automatic test_commit();
    int done_before;
    step(1, 1);
    run(10);
    done_before = done_seen;
    step(0, 1);
    repeat (5) step(0, 0);
    step(1, 0);
    run(10);
    if (done_seen != done_before + 1)
      fail("in_ic_done not on the first sample after an idle commit");
    step(0, 1);
    step(0, 1);
    step(1, 1);
    step(1, 0);
    run(10);
    valid_percent = 50;
    run(500, 100);
    run(2000, 5);
    valid_percent = 100;
    run(200, 3);
    drain();
    if (done_seen < 10) fail("too few in_ic_done pulses");
  endtask

  task automatic test_reset();
    valid_percent = 80;
    for (int p = 0; p < 20; p++) begin
      run(rnd_range(10, 400), 5);
      reset_mid_traffic(rnd_range(1, 6));
      // the first cycle after the release refuses its sample, and the next one
      // is accepted with index 0 and the identity correction
      step(1, 0);
      if (ref_idx != 0) fail("sample accepted in the first cycle after reset");
      step(1, 0);
      if (ref_idx != 1) fail("sample refused in the second cycle after reset");
    end
    run(500, 5);
  endtask

  initial begin
    int seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "";
    void'($value$plusargs("seed=%d", seed));
    rng_state = 32'h9E37_79B9 ^ seed;
    if (rng_state == 0) rng_state = 1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    case (test_name)
      "in_index": test_index();
      "in_gaps": test_gaps();
      "in_ovr": test_ovr();
      "in_corr": test_corr();
      "in_commit": test_commit();
      "in_reset": test_reset();
      default: fail($sformatf("unknown test '%s'", test_name));
    endcase
    drain();
    if (checked == 0) fail("no sample checked");
    $display("%0d samples checked, %0d overrange, %0d commits taken", checked, ovr_seen, done_seen);
    $display("TEST PASSED");
    $finish;
  end

endmodule
