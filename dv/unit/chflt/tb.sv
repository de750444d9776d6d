module tb;

  `include "mcd_defs.vh"

  localparam integer N = `MCD_NUM_CHANNELS;
  localparam integer LATENCY = 26;
  localparam integer AA_TAPS = 33;
  localparam integer NUM_SETS = 7;
  localparam integer HB_RESP_LEN = 640;
  localparam integer MAX_SKEW = 4;

  // commit kinds
  localparam integer KIND_NONE = 0;
  localparam integer KIND_FLUSH = 1;
  localparam integer KIND_HITLESS = 2;
  localparam integer KIND_RESTART = 3;

  // sample kinds
  localparam integer SAMPLE_MEDIUM = 0;
  localparam integer SAMPLE_FULL = 1;
  localparam integer SAMPLE_BINARY = 2;

  import "DPI-C" function void chflt_model_reset();
  import "DPI-C" function int chflt_model_saturations();
  import "DPI-C" function int chflt_model_pruning_check(
    input real max_offset,
    input real max_power
  );
  import "DPI-C" function int chflt_model_set_of(input int sps);
  import "DPI-C" function int chflt_model_item(
    input  int hdr,
    input  int ctl_hb,
    input  int ctl_sps,
    input  int in_i,
    input  int in_q,
    output int out_hdr,
    output int out_i,
    output int out_q
  );
  import "DPI-C" function void chflt_resp_tap(
    input int  k,
    input real value
  );
  import "DPI-C" function int chflt_resp_check(
    input int  set,
    input real max_ripple,
    input real min_stop_db
  );
  import "DPI-C" function void chflt_hb_resp_tap(
    input int  k,
    input real value
  );
  import "DPI-C" function int chflt_hb_resp_check(
    input int  hb,
    input real max_ripple,
    input real min_stop_db
  );

  reg clk;
  reg rst_n;
  reg gain_vld;
  reg [MCD_HDR_W-1:0] gain_hdr;
  reg [MCD_SW-1:0] gain_i;
  reg [MCD_SW-1:0] gain_q;
  reg [N*MCD_HB_W-1:0] ctl_hb;
  reg [N*MCD_SPS_W-1:0] ctl_sps;
  wire chflt_vld;
  wire [MCD_HDR_W-1:0] chflt_hdr;
  wire [MCD_SW-1:0] chflt_i;
  wire [MCD_SW-1:0] chflt_q;

  mcd_chflt #(
      .NUM_CHANNELS(N)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .gain_vld(gain_vld),
      .gain_hdr(gain_hdr),
      .gain_i(gain_i),
      .gain_q(gain_q),
      .ctl_hb(ctl_hb),
      .ctl_sps(ctl_sps),
      .chflt_vld(chflt_vld),
      .chflt_hdr(chflt_hdr),
      .chflt_i(chflt_i),
      .chflt_q(chflt_q)
  );

  typedef struct {
    longint cycle;
    int hdr;
    int i;
    int q;
  } expect_t;

  expect_t expected[$];

  string test;
  int seed;
  longint cycle;
  longint run_cycles;
  longint watchdog;
  int errors;
  int checked;
  int absorbed;
  int tokens_out;
  int prev_ch;
  int active;
  int commit_per_mille;
  int idle_percent;
  bit running;
  bit draining;

  int epoch[N];
  int gap[N];
  longint last[N];
  int kind[N];
  int skew[N];
  int sample_kind[N];
  int cfg_hb[N];
  int cfg_sps[N];
  int act_hb[N];
  int act_sps[N];

  // response test
  int resp_set;
  int resp_index;
  int resp_taps[AA_TAPS];
  int resp_hb;
  int resp_phase;
  real hb_taps[HB_RESP_LEN];

  // lowest ctl_sps of anti-alias sets 0 to 6, then the top of set 6
  int aa_sps_lo[NUM_SETS+1] = '{135301, 160563, 201851, 239862, 271319, 294257, 315228, 327681};

  // set boundary test
  localparam integer NUM_EDGES = 2 * (NUM_SETS - 1);
  localparam integer EDGE_ROUND_CYCLES = 2000;
  int edges;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  function automatic int random_range(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic int sps_in_set(int set);
    return random_range(aa_sps_lo[set], aa_sps_lo[set+1] - 1);
  endfunction

  function automatic int random_sample(int kind_of);
    case (kind_of)
      SAMPLE_FULL: return random_range(-131072, 131071);
      SAMPLE_BINARY: return ($urandom % 2) ? 131071 : -131072;
      default: return random_range(-32768, 32767);
    endcase
  endfunction

  task automatic fail(string why);
    $display("TEST FAILED: %s", why);
    $fatal(1, "%s", why);
  endtask

  // committed vectors for one channel
  // fewest cycles between items that keeps 8 cycles between symbols, R x w >= 8
  function automatic int min_gap(int hb, int sps);
    int w;
    w = (1 << hb) * ((sps * 31) / (32 * 65536));
    if (w < 1) w = 1;
    return (8 + w - 1) / w;
  endfunction

  function automatic int spacing(int ch);
    int need;
    need = gap[ch];
    if (min_gap(act_hb[ch], act_sps[ch]) > need) need = min_gap(act_hb[ch], act_sps[ch]);
    if (min_gap(cfg_hb[ch], cfg_sps[ch]) > need) need = min_gap(cfg_hb[ch], cfg_sps[ch]);
    return need;
  endfunction

  task automatic commit_config(int ch, int hb, int sps);
    cfg_hb[ch] = hb;
    cfg_sps[ch] = sps;
    ctl_hb[ch*MCD_HB_W+:MCD_HB_W] = hb[MCD_HB_W-1:0];
    ctl_sps[ch*MCD_SPS_W+:MCD_SPS_W] = sps[MCD_SPS_W-1:0];
  endtask

  // even k at the lowest ctl_sps of set k / 2 + 1, odd k one lsb below it
  task automatic commit_edge(int ch, int k);
    int set;
    int sps;
    set = k / 2 + 1 - k % 2;
    sps = aa_sps_lo[k/2+1] - k % 2;
    if (chflt_model_set_of(sps) != set) begin
      fail($sformatf("model puts ctl_sps %0d in set %0d, not %0d", sps, chflt_model_set_of(sps),
                     set));
    end
    commit_config(ch, k % 5, sps);
    edges++;
  endtask

  task automatic schedule(int ch, int what);
    kind[ch] = what;
    skew[ch] = random_range(0, MAX_SKEW);
    if (what == KIND_FLUSH) begin
      commit_config(ch, (ch == 0 && test == "chflt_hb4_b2b") ? 4 : random_range(0, 4), sps_in_set(
                    random_range(0, NUM_SETS - 1)));
    end
  endtask

  // one item into the dut and the model
  task automatic send(int ch, int flags, int sample_i, int sample_q);
    int hdr;
    int out_hdr;
    int out_i;
    int out_q;
    hdr = (ch << MCD_HDR_CH_LSB) | (epoch[ch] << MCD_HDR_EPOCH_LSB) | flags;
    gain_vld <= 1'b1;
    gain_hdr <= hdr[MCD_HDR_W-1:0];
    gain_i   <= sample_i[MCD_SW-1:0];
    gain_q   <= sample_q[MCD_SW-1:0];
    last[ch] = cycle;
    prev_ch  = ch;
    if (chflt_model_item(
            hdr, cfg_hb[ch], cfg_sps[ch], sample_i, sample_q, out_hdr, out_i, out_q
        ) != 0) begin
      expected.push_back('{cycle + LATENCY + 1, out_hdr, out_i, out_q});
    end else begin
      absorbed++;
    end
  endtask

  task automatic idle();
    gain_vld <= 1'b0;
    gain_hdr <= $urandom;
    gain_i   <= $urandom;
    gain_q   <= $urandom;
    prev_ch = -1;
  endtask

  // random traffic of several channels
  task automatic drive_random();
    int cand  [$];
    int ch;
    int flags;
    if (cycle >= run_cycles) begin
      idle();
      return;
    end
    if (int'($urandom % 1000) < commit_per_mille) begin
      ch = random_range(0, active - 1);
      if (kind[ch] == KIND_NONE) begin
        case ($urandom % 4)
          0, 1: schedule(ch, KIND_FLUSH);
          2: schedule(ch, KIND_HITLESS);
          default: schedule(ch, KIND_RESTART);
        endcase
      end
    end
    for (int c = 0; c < active; c++) begin
      if (c != prev_ch && cycle - last[c] >= spacing(c)) cand.push_back(c);
    end
    if (cand.size() == 0 || int'($urandom % 100) < idle_percent) begin
      idle();
      return;
    end
    // the first candidate is the longest waiting, as in the arbiter
    ch = cand[0];
    foreach (cand[k]) if (last[cand[k]] < last[ch]) ch = cand[k];
    if (test == "chflt_hb4_b2b" && cand[0] == 0) ch = 0;
    flags = 0;
    if (kind[ch] != KIND_NONE) begin
      if (skew[ch] > 0) begin
        skew[ch]--;
      end else begin
        case (kind[ch])
          KIND_FLUSH: flags = 3;
          KIND_HITLESS: flags = 1;
          default: flags = 6;
        endcase
        if (kind[ch] != KIND_RESTART) epoch[ch] = (epoch[ch] + 1) % 16;
        if (kind[ch] == KIND_FLUSH) begin
          act_hb[ch]  = cfg_hb[ch];
          act_sps[ch] = cfg_sps[ch];
        end
        kind[ch] = KIND_NONE;
      end
    end
    send(ch, flags, random_sample(sample_kind[ch]), random_sample(sample_kind[ch]));
  endtask

  // one impulse run of channel 0, opened by a flushing token, the impulse at item phase
  task automatic send_impulse(int hb, int sps, int phase);
    int flags;
    int value;
    flags = 0;
    if (resp_index == 0) begin
      commit_config(0, hb, sps);
      epoch[0] = (epoch[0] + 1) % 16;
      flags = 3;
    end
    value = (resp_index == phase) ? 131071 : 0;
    send(0, flags, value, -value - (value != 0));
    resp_index++;
  endtask

  // impulse responses of every anti-alias set
  task automatic drive_response();
    if (resp_set >= NUM_SETS || cycle % 2 != 0) begin
      idle();
      return;
    end
    send_impulse(0, sps_in_set(resp_set), 0);
    if (resp_index == AA_TAPS) begin
      resp_index = 0;
      resp_set++;
    end
  endtask

  // impulses through every halfband count, one run per input phase of the
  // decimation, with set 0 after the cascade
  task automatic drive_hb_response();
    if (resp_hb > MCD_HB_MAX || cycle % 2 != 0) begin
      idle();
      return;
    end
    send_impulse(resp_hb, aa_sps_lo[1] - 1, resp_phase);
    if (resp_index == HB_RESP_LEN) begin
      resp_index = 0;
      resp_phase++;
      if (resp_phase == (1 << resp_hb)) begin
        resp_phase = 0;
        resp_hb++;
      end
    end
  endtask

  // response capture from the dut output
  int capture_set;
  int capture_index;

  task automatic judge(int result, string what);
    if (result != 0) begin
      errors++;
      $display("%s misses its pass band or rejection", what);
    end
  endtask

  task automatic capture(int value);
    resp_taps[capture_index] = value;
    capture_index++;
    if (capture_index == AA_TAPS) begin
      for (int k = 0; k < AA_TAPS; k++) chflt_resp_tap(k, real'(resp_taps[k]) / 131071.0);
      judge(chflt_resp_check(capture_set, 0.01, 50.0), $sformatf("anti-alias set %0d", capture_set));
      capture_index = 0;
      capture_set++;
    end
  endtask

  // cascade response capture, output m of phase p is tap m 2^hb - p
  int capture_hb;
  int capture_phase;

  task automatic capture_hb_response(int value);
    int tap;
    tap = capture_index * (1 << capture_hb) - capture_phase;
    if (tap >= 0 && tap < HB_RESP_LEN) hb_taps[tap] = real'(value) / 131071.0;
    capture_index++;
    if (capture_index == HB_RESP_LEN >> capture_hb) begin
      capture_index = 0;
      capture_phase++;
      if (capture_phase == (1 << capture_hb)) begin
        for (int k = 0; k < HB_RESP_LEN; k++) chflt_hb_resp_tap(k, hb_taps[k]);
        judge(chflt_hb_resp_check(capture_hb, 0.003, 60.0), $sformatf("halfband count %0d",
                                                                       capture_hb));
        capture_phase = 0;
        capture_hb++;
      end
    end
  endtask

  // output check against the model, cycle by cycle
  task automatic check_output();
    expect_t head;
    if (expected.size() != 0 && expected[0].cycle < cycle) begin
      fail($sformatf("missing output due in cycle %0d", expected[0].cycle));
    end
    if (expected.size() != 0 && expected[0].cycle == cycle) begin
      head = expected.pop_front();
      if (!chflt_vld) begin
        fail($sformatf("no output in cycle %0d, expected hdr %h", cycle, head.hdr));
      end
      if (chflt_hdr !== head.hdr[MCD_HDR_W-1:0] || chflt_i !== head.i[MCD_SW-1:0] ||
          chflt_q !== head.q[MCD_SW-1:0]) begin
        errors++;
        $display("mismatch cycle %0d: hdr %h i %0d q %0d, expected hdr %h i %0d q %0d", cycle,
                 chflt_hdr, $signed(chflt_i), $signed(chflt_q), head.hdr[MCD_HDR_W-1:0], head.i,
                 head.q);
        if (errors > 10) fail("too many mismatches");
      end
      checked++;
      if (chflt_hdr[MCD_HDR_TOK]) tokens_out++;
      if (test == "chflt_aa_response") capture($signed(chflt_i));
      if (test == "chflt_hb_response") capture_hb_response($signed(chflt_i));
    end else if (chflt_vld) begin
      fail($sformatf("unexpected output in cycle %0d, hdr %h", cycle, chflt_hdr));
    end
  endtask

  always @(posedge clk) begin
    if (running) begin
      check_output();
      if (test == "chflt_aa_response") drive_response();
      else if (test == "chflt_hb_response") drive_hb_response();
      else drive_random();
      cycle++;
      if (cycle > watchdog) fail("watchdog");
    end
  end

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "chflt_random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    chflt_model_reset();

    gain_vld = 1'b0;
    gain_hdr = '0;
    gain_i = '0;
    gain_q = '0;
    ctl_hb = '0;
    ctl_sps = '0;
    rst_n = 1'b0;
    running = 1'b0;
    cycle = 0;
    errors = 0;
    checked = 0;
    absorbed = 0;
    tokens_out = 0;
    prev_ch = -1;
    resp_set = 0;
    resp_index = 0;
    capture_set = 0;
    capture_index = 0;
    resp_hb = 1;
    resp_phase = 0;
    capture_hb = 1;
    capture_phase = 0;
    edges = 0;
    active = N;
    run_cycles = 40000;
    commit_per_mille = 4;
    idle_percent = 10;

    for (int c = 0; c < N; c++) begin
      epoch[c] = int'($urandom % 16);
      gap[c] = random_range(2, 12);
      act_hb[c] = 0;
      act_sps[c] = 327680;
      last[c] = -100;
      sample_kind[c] = random_range(0, 2);
      schedule(c, KIND_FLUSH);
      skew[c] = 0;
    end

    case (test)
      "chflt_random": begin
      end
      "chflt_hb4_b2b": begin
        // channel 0 at hb 4 every second cycle, the others fill the gaps
        commit_config(0, 4, sps_in_set(random_range(0, NUM_SETS - 1)));
        gap[0] = 2;
        sample_kind[0] = SAMPLE_FULL;
        for (int c = 1; c < N; c++) gap[c] = 2 * (N - 1);
        idle_percent = 0;
        commit_per_mille = 2;
      end
      "chflt_hitless": begin
        for (int c = 0; c < N; c++) commit_config(c, 4 - (c % 2), sps_in_set(c % NUM_SETS));
        commit_per_mille = 0;
      end
      "chflt_reset": begin
      end
      "chflt_aa_edges": begin
        for (int c = 0; c < N && c < NUM_EDGES; c++) commit_edge(c, c);
        commit_per_mille = 0;
        run_cycles = EDGE_ROUND_CYCLES * ((NUM_EDGES + N - 1) / N);
      end
      "chflt_aa_response": begin
        active = 1;
        run_cycles = 2 * AA_TAPS * NUM_SETS + 4;
      end
      "chflt_hb_response": begin
        active = 1;
        run_cycles = 2 * HB_RESP_LEN * 30 + 4;
      end
      default: fail($sformatf("unknown test %s", test));
    endcase
    watchdog = run_cycles + 10 * LATENCY + 1000;

    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (2) @(posedge clk);
    running = 1'b1;

    // reset in mid-traffic, then every channel starts again with a flush
    if (test == "chflt_reset") begin
      wait (cycle >= run_cycles / 2);
      @(negedge clk);
      running = 1'b0;
      rst_n = 1'b0;
      gain_vld = 1'b0;
      expected.delete();
      chflt_model_reset();
      prev_ch = -1;
      for (int c = 0; c < N; c++) begin
        schedule(c, KIND_FLUSH);
        skew[c] = 0;
        last[c] = -100;
        act_hb[c] = 0;
        act_sps[c] = 327680;
      end
      repeat (3) begin
        @(negedge clk);
        if (chflt_vld) fail("output valid in reset");
      end
      rst_n   = 1'b1;
      running = 1'b1;
    end

    // hitless tokens at every decimation phase of channel 0
    if (test == "chflt_hitless") begin
      while (cycle < run_cycles) begin
        @(posedge clk);
        if (kind[0] == KIND_NONE && cycle % 37 == 0) schedule(0, KIND_HITLESS);
        if (kind[1] == KIND_NONE && cycle % 53 == 0) schedule(1, KIND_HITLESS);
        if (N > 2 && kind[2] == KIND_NONE && cycle % 401 == 0) schedule(2, KIND_FLUSH);
      end
    end

    // one round of edges per N channels, each later round with a flushing token
    if (test == "chflt_aa_edges") begin
      for (int k = N; k < NUM_EDGES; k++) begin
        if (k % N == 0) begin
          wait (cycle >= EDGE_ROUND_CYCLES * (k / N));
          @(negedge clk);
        end
        schedule(k % N, KIND_FLUSH);
        commit_edge(k % N, k);
      end
    end

    wait (cycle >= run_cycles + LATENCY + 10);
    if (expected.size() != 0) fail($sformatf("%0d outputs never came", expected.size()));
    if (checked == 0) fail("no output checked");
    if (test == "chflt_random" && chflt_model_saturations() == 0) fail("no output saturated");
    if (test == "chflt_random" && chflt_model_pruning_check(0.1, 0.2) != 0) begin
      fail("pruning offset or noise above the spec");
    end
    if (test == "chflt_aa_response" && capture_set != NUM_SETS) begin
      fail("not every anti-alias set measured");
    end
    if (test == "chflt_hb_response" && capture_hb != MCD_HB_MAX + 1) begin
      fail("not every halfband count measured");
    end
    if (test == "chflt_aa_edges" && edges != NUM_EDGES) fail("not every set boundary committed");
    if (test != "chflt_aa_response" && absorbed == 0) fail("no item was absorbed");
    if (errors != 0) fail($sformatf("%0d errors", errors));
    $display("%0d saturated, checked %0d outputs, %0d items absorbed, %0d tokens out",
             chflt_model_saturations(), checked, absorbed, tokens_out);
    $display("TEST PASSED");
    $finish;
  end

endmodule
