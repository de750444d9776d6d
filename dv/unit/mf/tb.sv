module tb;

  `include "mcd_defs.vh"

  localparam integer N = `MCD_NUM_CHANNELS;
  localparam integer LANES = 2;
  localparam integer LATENCY = 8;
  localparam integer LOAD_CYCLES = 3;

  // commit kinds
  localparam integer KIND_NONE = 0;
  localparam integer KIND_FLUSH = 1;
  localparam integer KIND_HITLESS = 2;
  localparam integer KIND_MOVE = 3;
  localparam integer KIND_RESTART = 4;

  import "DPI-C" function void mf_model_reset();
  import "DPI-C" function int mf_model_saturations();
  import "DPI-C" function void mf_model_load(
    input int lane,
    input int ch,
    input int rolloff
  );
  import "DPI-C" function int mf_model_item(
    input  int lane,
    input  int hdr,
    input  int in_i,
    input  int in_q,
    output int out_i,
    output int out_q
  );

  reg clk;
  reg rst_n;
  reg [LANES-1:0] tim_vld;
  reg [LANES*MCD_HDR_W-1:0] tim_hdr;
  reg [LANES*MCD_SW-1:0] tim_i;
  reg [LANES*MCD_SW-1:0] tim_q;
  reg ctl_mf_load_vld;
  reg [MCD_CH_W-1:0] ctl_mf_load_ch;
  reg [MCD_ROLLOFF_W-1:0] ctl_mf_load_rolloff;
  reg [MCD_LANE_W-1:0] ctl_mf_load_lane;
  wire [LANES-1:0] mf_vld;
  wire [LANES*MCD_HDR_W-1:0] mf_hdr;
  wire [LANES*MCD_SW-1:0] mf_i;
  wire [LANES*MCD_SW-1:0] mf_q;

  genvar ln;
  generate
    for (ln = 0; ln < LANES; ln = ln + 1) begin : g_lane
      mcd_mf #(
          .NUM_CHANNELS(N),
          .LANE(ln)
      ) dut (
          .clk(clk),
          .rst_n(rst_n),
          .tim_vld(tim_vld[ln]),
          .tim_hdr(tim_hdr[ln*MCD_HDR_W+:MCD_HDR_W]),
          .tim_i(tim_i[ln*MCD_SW+:MCD_SW]),
          .tim_q(tim_q[ln*MCD_SW+:MCD_SW]),
          .ctl_mf_load_vld(ctl_mf_load_vld),
          .ctl_mf_load_ch(ctl_mf_load_ch),
          .ctl_mf_load_rolloff(ctl_mf_load_rolloff),
          .ctl_mf_load_lane(ctl_mf_load_lane),
          .mf_vld(mf_vld[ln]),
          .mf_hdr(mf_hdr[ln*MCD_HDR_W+:MCD_HDR_W]),
          .mf_i(mf_i[ln*MCD_SW+:MCD_SW]),
          .mf_q(mf_q[ln*MCD_SW+:MCD_SW])
      );
    end
  endgenerate

  typedef struct {
    longint cycle;
    int hdr;
    int i;
    int q;
  } expect_t;

  typedef struct {
    int ch;
    int rolloff;
    int lane;
  } load_t;

  expect_t expected[LANES][$];
  load_t loads[$];

  string test;
  int seed;
  longint cycle;
  longint run_cycles;
  longint watchdog;
  int errors;
  int checked;
  int tokens_out;
  int commit_per_mille;
  int min_load_gap;
  int max_load_gap;
  bit running;
  int prev_ch[LANES];

  int lane[N];
  int epoch[N];
  int rolloff[N];
  int gap[N];
  longint last[N];
  int kind[N];
  int target_lane[N];
  int target_rolloff[N];
  bit load_done[N];
  longint tok_ready[N];
  bit ontime_next[N];
  bit suspended[N];

  // channel 0 outputs per commit of the directed sequence
  int sequence_step;
  int sequence_outputs[8];

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  function automatic int random_range(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  task automatic fail(string why);
    $display("TEST FAILED: %s", why);
    $fatal(1, "%s", why);
  endtask

  // a commit of one channel: a load for every token, then the token
  task automatic start_commit(int ch, int what, int new_rolloff, int new_lane);
    kind[ch] = what;
    target_rolloff[ch] = new_rolloff;
    target_lane[ch] = new_lane;
    load_done[ch] = 1'b0;
    tok_ready[ch] = cycle + 1000000;
    if (what == KIND_MOVE) suspended[ch] = 1'b1;
    if (what == KIND_RESTART) begin
      tok_ready[ch] = cycle;
      load_done[ch] = 1'b1;
    end else begin
      loads.push_back('{ch, new_rolloff, new_lane});
    end
  endtask

  task automatic random_commit(int ch);
    case ($urandom % 6)
      0: start_commit(ch, KIND_FLUSH, random_range(5, 35), lane[ch]);
      1: start_commit(ch, KIND_FLUSH, rolloff[ch], lane[ch]);
      2: start_commit(ch, KIND_HITLESS, rolloff[ch], lane[ch]);
      3: start_commit(ch, KIND_MOVE, random_range(5, 35), 1 - lane[ch]);
      default: start_commit(ch, KIND_RESTART, rolloff[ch], lane[ch]);
    endcase
  endtask

  // one load request per cycle
  task automatic drive_load();
    load_t head;
    if (loads.size() == 0) begin
      ctl_mf_load_vld <= 1'b0;
      ctl_mf_load_ch <= $urandom;
      ctl_mf_load_rolloff <= $urandom;
      ctl_mf_load_lane <= $urandom;
      return;
    end
    head = loads.pop_front();
    ctl_mf_load_vld <= 1'b1;
    ctl_mf_load_ch <= head.ch[MCD_CH_W-1:0];
    ctl_mf_load_rolloff <= head.rolloff[MCD_ROLLOFF_W-1:0];
    ctl_mf_load_lane <= head.lane[MCD_LANE_W-1:0];
    mf_model_load(head.lane, head.ch, head.rolloff);
    load_done[head.ch] = 1'b1;
    tok_ready[head.ch] = cycle + random_range(min_load_gap, max_load_gap);
    // a moving channel also waits for its old lane to drain
    if (kind[head.ch] == KIND_MOVE && tok_ready[head.ch] < last[head.ch] + LATENCY + 4) begin
      tok_ready[head.ch] = last[head.ch] + LATENCY + 4;
    end
  endtask

  task automatic drive_lane(int l);
    int cand[$];
    int ch;
    int flags;
    int hdr;
    int sample_i;
    int sample_q;
    int out_i;
    int out_q;
    for (int c = 0; c < N; c++) begin
      if (c == prev_ch[l] || cycle - last[c] < gap[c]) continue;
      if (suspended[c]) begin
        if (kind[c] != KIND_NONE && load_done[c] && cycle >= tok_ready[c] && target_lane[c] == l)
          cand.push_back(c);
      end else if (lane[c] == l) begin
        cand.push_back(c);
      end
    end
    if (cycle >= run_cycles || cand.size() == 0 || $urandom % 8 == 0) begin
      tim_vld[l] <= 1'b0;
      tim_hdr[l*MCD_HDR_W+:MCD_HDR_W] <= $urandom;
      tim_i[l*MCD_SW+:MCD_SW] <= $urandom;
      tim_q[l*MCD_SW+:MCD_SW] <= $urandom;
      prev_ch[l] = -1;
      return;
    end
    ch = cand[$urandom%cand.size()];
    flags = 0;
    if (kind[ch] != KIND_NONE && load_done[ch] && cycle >= tok_ready[ch]) begin
      case (kind[ch])
        KIND_HITLESS: flags = 1;
        KIND_RESTART: flags = 6;
        default: flags = 3;
      endcase
      if (kind[ch] != KIND_RESTART) begin
        epoch[ch]   = (epoch[ch] + 1) % 16;
        rolloff[ch] = target_rolloff[ch];
      end
      lane[ch] = target_lane[ch];
      suspended[ch] = 1'b0;
      kind[ch] = KIND_NONE;
      if (ch == 0) sequence_step++;
    end
    if (ontime_next[ch]) flags = flags | 8;
    ontime_next[ch] = !ontime_next[ch];
    hdr = (ch << MCD_HDR_CH_LSB) | (epoch[ch] << MCD_HDR_EPOCH_LSB) | flags;
    case ($urandom % 4)
      0: begin
        sample_i = ($urandom % 2) ? 131071 : -131072;
        sample_q = ($urandom % 2) ? 131071 : -131072;
      end
      default: begin
        sample_i = random_range(-131072, 131071);
        sample_q = random_range(-131072, 131071);
      end
    endcase
    tim_vld[l] <= 1'b1;
    tim_hdr[l*MCD_HDR_W+:MCD_HDR_W] <= hdr[MCD_HDR_W-1:0];
    tim_i[l*MCD_SW+:MCD_SW] <= sample_i[MCD_SW-1:0];
    tim_q[l*MCD_SW+:MCD_SW] <= sample_q[MCD_SW-1:0];
    last[ch]   = cycle;
    prev_ch[l] = ch;
    if (mf_model_item(l, hdr, sample_i, sample_q, out_i, out_q) < 0) begin
      fail($sformatf("stimulus error, channel %0d reads a bank never loaded", ch));
    end
    expected[l].push_back('{cycle + LATENCY + 1, hdr, out_i, out_q});
  endtask

  task automatic check_lane(int l);
    expect_t head;
    if (expected[l].size() != 0 && expected[l][0].cycle < cycle) begin
      fail($sformatf("lane %0d missing output due in cycle %0d", l, expected[l][0].cycle));
    end
    if (expected[l].size() != 0 && expected[l][0].cycle == cycle) begin
      head = expected[l].pop_front();
      if (!mf_vld[l]) fail($sformatf("lane %0d no output in cycle %0d", l, cycle));
      if (mf_hdr[l*MCD_HDR_W+:MCD_HDR_W] !== head.hdr[MCD_HDR_W-1:0] ||
          mf_i[l*MCD_SW+:MCD_SW] !== head.i[MCD_SW-1:0] ||
          mf_q[l*MCD_SW+:MCD_SW] !== head.q[MCD_SW-1:0]) begin
        errors++;
        $display("lane %0d mismatch cycle %0d: hdr %h i %0d q %0d, expected hdr %h i %0d q %0d", l,
                 cycle, mf_hdr[l*MCD_HDR_W+:MCD_HDR_W], $signed(mf_i[l*MCD_SW+:MCD_SW]),
                 $signed(mf_q[l*MCD_SW+:MCD_SW]), head.hdr[MCD_HDR_W-1:0], head.i, head.q);
        if (errors > 10) fail("too many mismatches");
      end
      checked++;
      if (head.hdr & 1) tokens_out++;
      if (((head.hdr >> MCD_HDR_CH_LSB) & 31) == 0) sequence_outputs[sequence_step]++;
    end else if (mf_vld[l]) begin
      fail($sformatf("lane %0d unexpected output in cycle %0d", l, cycle));
    end
  endtask

  always @(posedge clk) begin
    if (running) begin
      for (int l = 0; l < LANES; l++) check_lane(l);
      drive_load();
      for (int l = 0; l < LANES; l++) drive_lane(l);
      if (cycle < run_cycles - 2000 && int'($urandom % 1000) < commit_per_mille) begin
        automatic int ch = random_range(test == "mf_bank_sequence" ? 1 : 0, N - 1);
        if (kind[ch] == KIND_NONE && ch < N) random_commit(ch);
      end
      cycle++;
      if (cycle > watchdog) fail("watchdog");
    end
  end

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "mf_random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    mf_model_reset();

    tim_vld = '0;
    tim_hdr = '0;
    tim_i = '0;
    tim_q = '0;
    ctl_mf_load_vld = 1'b0;
    ctl_mf_load_ch = '0;
    ctl_mf_load_rolloff = '0;
    ctl_mf_load_lane = '0;
    rst_n = 1'b0;
    running = 1'b0;
    cycle = 0;
    errors = 0;
    checked = 0;
    tokens_out = 0;
    run_cycles = 30000;
    commit_per_mille = 20;
    min_load_gap = LOAD_CYCLES;
    max_load_gap = 80;
    sequence_step = 0;
    for (int k = 0; k < 8; k++) sequence_outputs[k] = 0;
    for (int l = 0; l < LANES; l++) prev_ch[l] = -1;

    for (int c = 0; c < N; c++) begin
      epoch[c] = int'($urandom % 16);
      lane[c] = int'($urandom % LANES);
      rolloff[c] = random_range(5, 35);
      gap[c] = random_range(4, 16);
      last[c] = -100;
      ontime_next[c] = $urandom % 2;
      suspended[c] = 1'b0;
      kind[c] = KIND_NONE;
    end

    case (test)
      "mf_random": begin
      end
      "mf_bank_sequence": begin
        run_cycles = 16000;
        commit_per_mille = 10;
        lane[0] = 0;
        rolloff[0] = 20;
        gap[0] = 4;
      end
      "mf_reset": begin
      end
      "mf_load_b2b": begin
        min_load_gap = LOAD_CYCLES;
        max_load_gap = LOAD_CYCLES;
        commit_per_mille = 0;
        for (int c = 0; c < N; c++) gap[c] = 4;
      end
      default: fail($sformatf("unknown test %s", test));
    endcase
    watchdog = run_cycles + 1000;

    // every channel starts with a flushing token on its lane
    for (int c = 0; c < N; c++) begin
      start_commit(c, KIND_FLUSH, rolloff[c], lane[c]);
      suspended[c] = 1'b1;
    end

    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (2) @(posedge clk);
    running = 1'b1;

    // reset in mid-traffic; the coefficient banks are loaded again before the tokens
    if (test == "mf_reset") begin
      wait (cycle >= run_cycles / 2);
      @(negedge clk);
      running = 1'b0;
      rst_n = 1'b0;
      tim_vld = '0;
      ctl_mf_load_vld = 1'b0;
      for (int l = 0; l < LANES; l++) begin
        expected[l].delete();
        prev_ch[l] = -1;
      end
      loads.delete();
      mf_model_reset();
      for (int c = 0; c < N; c++) begin
        last[c] = -100;
        start_commit(c, KIND_FLUSH, rolloff[c], lane[c]);
        suspended[c] = 1'b1;
      end
      repeat (3) begin
        @(negedge clk);
        if (mf_vld != 0) fail("output valid in reset");
      end
      rst_n   = 1'b1;
      running = 1'b1;
    end

    if (test == "mf_bank_sequence") begin
      // roll-off change, a commit without one, a lane move, then hitless and restart
      wait (cycle >= 2000 && kind[0] == KIND_NONE);
      start_commit(0, KIND_FLUSH, 35, 0);
      wait (cycle >= 4000 && kind[0] == KIND_NONE);
      start_commit(0, KIND_FLUSH, 35, 0);
      wait (cycle >= 6000 && kind[0] == KIND_NONE);
      start_commit(0, KIND_MOVE, 35, 1);
      wait (cycle >= 8000 && kind[0] == KIND_NONE);
      start_commit(0, KIND_HITLESS, 35, 1);
      wait (cycle >= 10000 && kind[0] == KIND_NONE);
      start_commit(0, KIND_RESTART, 35, 1);
      wait (cycle >= 12000 && kind[0] == KIND_NONE);
      start_commit(0, KIND_MOVE, 5, 0);
    end

    if (test == "mf_load_b2b") begin
      // every channel commits at once, loads on consecutive cycles, tokens at the minimum gap
      for (int round = 0; round < 20; round++) begin
        wait (cycle == 1000 * (round + 1));
        for (int c = 0; c < N; c++) begin
          if (kind[c] == KIND_NONE) begin
            if (round % 2 == 0) start_commit(c, KIND_FLUSH, random_range(5, 35), lane[c]);
            else start_commit(c, KIND_HITLESS, rolloff[c], lane[c]);
          end
        end
      end
    end

    wait (cycle >= run_cycles + LATENCY + 10);
    for (int l = 0; l < LANES; l++) begin
      if (expected[l].size() != 0) fail($sformatf("lane %0d: outputs never came", l));
    end
    if (checked == 0) fail("no output checked");
    if (test == "mf_random" && mf_model_saturations() == 0) fail("no output saturated");
    if (test == "mf_bank_sequence") begin
      if (sequence_step != 7) fail($sformatf("sequence reached step %0d of 7", sequence_step));
      for (int k = 1; k < 8; k++) begin
        $display("channel 0 step %0d: %0d outputs", k, sequence_outputs[k]);
        if (sequence_outputs[k] < 100) fail($sformatf("too few outputs in step %0d", k));
      end
    end
    if (errors != 0) fail($sformatf("%0d errors", errors));
    $display("%0d saturated, checked %0d outputs, %0d tokens out", mf_model_saturations(), checked,
             tokens_out);
    $display("TEST PASSED");
    $finish;
  end

endmodule
