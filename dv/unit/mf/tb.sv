module tb;

  `include "mcd_defs.vh"

  localparam integer N = `MCD_NUM_CHANNELS;
  localparam integer LANES = 2;
  localparam integer LATENCY = 12;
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
  import "DPI-C" function void mf_model_est(
    input int lane,
    input int ch,
    input int rcnt,
    input int sym,
    input int freq,
    input int acq
  );
  import "DPI-C" function int mf_model_item(
    input  int lane,
    input  int hdr,
    input  int in_i,
    input  int in_q,
    input  int fstep,
    input  int gdelay,
    input  int hb,
    input  int sps,
    output int out_i,
    output int out_q
  );
  import "DPI-C" function int mf_model_loads(input int lane);
  import "DPI-C" function int mf_model_drops(input int lane);
  import "DPI-C" function int mf_model_discards(input int lane);
  import "DPI-C" function int mf_model_steps(input int lane);
  import "DPI-C" function int mf_model_replaced(input int lane);
  import "DPI-C" function int mf_model_step_flushes(input int lane);
  import "DPI-C" function int mf_model_both(input int lane);
  import "DPI-C" function int mf_model_carried(input int lane);
  import "DPI-C" function int mf_model_carried_pending(input int lane);
  import "DPI-C" function int mf_model_carried_applied(input int lane);
  import "DPI-C" function int mf_model_acq_outputs(input int lane);
  import "DPI-C" function int mf_model_acq_ends(input int lane);
  import "DPI-C" function int mf_model_acq_drops(input int lane);
  import "DPI-C" function int mf_model_droop_outputs(
    input int lane,
    input int bin
  );
  import "DPI-C" function int mf_model_droop_ends(input int lane);
  import "DPI-C" function int mf_model_acq_kept(input int lane);
  import "DPI-C" function int mf_model_acq_resumed_ends(input int lane);
  import "DPI-C" function real mf_model_double_i();
  import "DPI-C" function real mf_model_double_q();
  import "DPI-C" function void mf_gen_init(
    input int  id,
    input int  seed,
    input int  rolloff,
    input real esn0_db,
    input real offset,
    input real rms
  );
  import "DPI-C" function void mf_gen_next(
    input  int id,
    output int out_i,
    output int out_q
  );
  import "DPI-C" function void mf_gen_output(
    input int  id,
    input int  n,
    input int  fixed_i,
    input int  fixed_q,
    input real dbl_i,
    input real dbl_q
  );
  import "DPI-C" function real mf_gen_mer_fixed(input int id);
  import "DPI-C" function real mf_gen_mer_double(input int id);
  import "DPI-C" function int mf_gen_count(input int id);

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
  reg [N*MCD_CFREQ_W-1:0] ctl_mf_fstep;
  reg [N*MCD_GDELAY_W-1:0] ctl_mf_gdelay;
  reg [N*MCD_HB_W-1:0] ctl_hb;
  reg [N*MCD_SPS_W-1:0] ctl_sps;
  reg [LANES-1:0] car_est_vld;
  reg [LANES*MCD_CH_W-1:0] car_est_ch;
  reg [LANES*MCD_RCNT_W-1:0] car_est_rcnt;
  reg [LANES*MCD_FB_SYM_W-1:0] car_est_sym;
  reg [LANES*MCD_CFREQ_W-1:0] car_est_freq;
  reg [LANES-1:0] car_est_acq;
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
          .ctl_mf_fstep(ctl_mf_fstep),
          .ctl_mf_gdelay(ctl_mf_gdelay),
          .ctl_hb(ctl_hb),
          .ctl_sps(ctl_sps),
          .car_est_vld(car_est_vld[ln]),
          .car_est_ch(car_est_ch[ln*MCD_CH_W+:MCD_CH_W]),
          .car_est_rcnt(car_est_rcnt[ln*MCD_RCNT_W+:MCD_RCNT_W]),
          .car_est_sym(car_est_sym[ln*MCD_FB_SYM_W+:MCD_FB_SYM_W]),
          .car_est_freq(car_est_freq[ln*MCD_CFREQ_W+:MCD_CFREQ_W]),
          .car_est_acq(car_est_acq[ln]),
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
    int gen;
    int n;
    real dbl_i;
    real dbl_q;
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

  // estimate and step stimulus
  int est_per_mille;
  int same_cycle_per_mille;
  int flush_est_per_mille;
  int wrong_tag_per_mille;
  int returned_per_mille;
  int hitless_share;
  int long_delay_share;
  int estimates;
  int same_cycle_estimates;
  int back_to_back;
  int left_lane_estimates;

  int lane[N];
  int epoch[N];
  int rcnt[LANES][N];
  int symbols[N];
  int items[N];
  int rolloff[N];
  int gap[N];
  longint last[N];
  longint last_tok[N];
  int kind[N];
  int target_lane[N];
  int target_rolloff[N];
  bit load_done[N];
  longint tok_ready[N];
  bit ontime_next[N];
  bit suspended[N];
  bit active[N];
  int gen_id[N];
  int fstep[N];
  int gdelay[N];
  int hb[N];
  int sps[N];
  int next_bin;
  bit plan_vld[N];
  int plan_sym[N];
  int plan_freq[N];

  // lane that counted the symbols of each channel
  int count_lane[N];

  // estimate of a moving channel on the lane it left
  bit left_vld[LANES];
  int left_ch[LANES];
  int left_sym[LANES];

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

  function automatic int random_freq();
    // mostly within the 10% pull-in, sometimes any word
    if ($urandom % 8 == 0) return int'($urandom);
    return random_range(-214748365, 214748365);
  endfunction

  // committed DECIM, drawn for every commit that flushes and held until the next commit
  task automatic draw_decim(int ch);
    if (test == "mf_acq_droop") begin
      if (ch != 0) return;
      // channel 0 walks through every bin of hb = 0 below 4 samples per symbol
      hb[ch]   = 0;
      sps[ch]  = 131072 + next_bin * 8192 + random_range(0, 8191);
      next_bin = (next_bin + 1) % 16;
    end else begin
      hb[ch] = ($urandom % 2) ? 0 : random_range(1, 4);
      case ($urandom % 8)
        0: sps[ch] = MCD_SPS_MIN;
        1: sps[ch] = 262143;
        2: sps[ch] = 262144;
        3: sps[ch] = MCD_SPS_MAX;
        default: sps[ch] = random_range(MCD_SPS_MIN, MCD_SPS_MAX);
      endcase
    end
    ctl_hb[ch*MCD_HB_W+:MCD_HB_W] <= hb[ch][MCD_HB_W-1:0];
    ctl_sps[ch*MCD_SPS_W+:MCD_SPS_W] <= sps[ch][MCD_SPS_W-1:0];
  endtask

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
    if (what == KIND_HITLESS) begin
      // held from here until the next commit, which comes at least 4 cycles after the token
      fstep[ch] = random_range(-21474836, 21474836);
      case ($urandom % 8)
        0: gdelay[ch] = 0;
        1: gdelay[ch] = 1;
        2: gdelay[ch] = 16;
        3: gdelay[ch] = 255;
        default:
        gdelay[ch] = ($urandom % 100 < long_delay_share) ? random_range(100, 255) :
            random_range(0, 60);
      endcase
      ctl_mf_fstep[ch*MCD_CFREQ_W+:MCD_CFREQ_W] <= fstep[ch];
      ctl_mf_gdelay[ch*MCD_GDELAY_W+:MCD_GDELAY_W] <= gdelay[ch][MCD_GDELAY_W-1:0];
    end
    if (what == KIND_FLUSH || what == KIND_MOVE) draw_decim(ch);
    if (what == KIND_RESTART) begin
      tok_ready[ch] = cycle;
      load_done[ch] = 1'b1;
    end else begin
      loads.push_back('{ch, new_rolloff, new_lane});
    end
  endtask

  task automatic random_commit(int ch);
    if (test == "mf_est_move") begin
      start_commit(ch, KIND_MOVE, random_range(5, 35), 1 - lane[ch]);
      return;
    end
    if (test == "mf_acq_rolloff" || test == "mf_acq_returned") begin
      start_commit(ch, ($urandom % 2) ? KIND_FLUSH : KIND_RESTART, rolloff[ch], lane[ch]);
      return;
    end
    if (test == "mf_acq_droop") begin
      case ($urandom % 4)
        0: start_commit(ch, KIND_RESTART, rolloff[ch], lane[ch]);
        1: start_commit(ch, KIND_HITLESS, rolloff[ch], lane[ch]);
        default: start_commit(ch, KIND_FLUSH, (ch == 0) ? random_range(5, 35) : rolloff[ch], lane[ch]);
      endcase
      return;
    end
    if ($urandom % 100 < hitless_share) begin
      start_commit(ch, KIND_HITLESS, rolloff[ch], lane[ch]);
      return;
    end
    case ($urandom % 5)
      0: start_commit(ch, KIND_FLUSH, random_range(5, 35), lane[ch]);
      1: start_commit(ch, KIND_FLUSH, rolloff[ch], lane[ch]);
      2: start_commit(ch, KIND_MOVE, random_range(5, 35), 1 - lane[ch]);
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

  // at most one estimate per lane and cycle, presented ahead of the item of the cycle;
  // ch and flags are those of the lane's item in this cycle, ch < 0 for none
  task automatic drive_est(int l, int ch, int flags);
    int cand [$];
    int c;
    int k;
    int r;
    int freq;
    bit go;
    bit returned;
    go = 1'b0;
    c = 0;
    k = 0;
    freq = random_freq();
    for (int x = 0; x < N; x++) begin
      if (plan_vld[x] && count_lane[x] == l && !suspended[x] && symbols[x] > plan_sym[x])
        cand.push_back(x);
    end
    r = 0;
    if (left_vld[l]) begin
      c = left_ch[l];
      k = left_sym[l];
      left_vld[l] = 1'b0;
      go = 1'b1;
      left_lane_estimates++;
    end else if (cand.size() != 0) begin
      c = cand[0];
      k = plan_sym[c];
      freq = plan_freq[c];
      plan_vld[c] = 1'b0;
      go = 1'b1;
    end else if (ch >= 0 && (flags & 8) != 0 && (flags & 2) == 0 && symbols[ch] >= 8 &&
                 int'($urandom % 1000) < same_cycle_per_mille) begin
      // the estimate arrives in the cycle of its own load item
      c  = ch;
      k  = symbols[ch] - 8;
      go = 1'b1;
      same_cycle_estimates++;
    end else if (ch >= 0 && (flags & 2) != 0 && symbols[ch] >= 1 &&
                 int'($urandom % 1000) < flush_est_per_mille) begin
      // a moving channel counted its symbols on the other lane, whose mcd_car sends the estimate
      if (count_lane[ch] == l) begin
        c  = ch;
        k  = symbols[ch] - 1;
        go = 1'b1;
      end else if (!left_vld[count_lane[ch]]) begin
        left_vld[count_lane[ch]] = 1'b1;
        left_ch[count_lane[ch]]  = ch;
        left_sym[count_lane[ch]] = symbols[ch] - 1;
      end
    end else if (int'($urandom % 1000) < est_per_mille) begin
      for (int x = 0; x < N; x++) begin
        if (active[x] && count_lane[x] == l && !suspended[x] && symbols[x] >= 1) cand.push_back(x);
      end
      if (cand.size() != 0) begin
        c  = cand[$urandom%cand.size()];
        k  = symbols[c] - 1 - random_range(0, (symbols[c] - 1 < 7) ? symbols[c] - 1 : 7);
        go = 1'b1;
      end
    end
    if (go) r = rcnt[l][c];
    returned = go && returned_per_mille > 0 && int'($urandom % 1000) < returned_per_mille;
    if (go && int'($urandom % 1000) < wrong_tag_per_mille) r = (r + random_range(1, 3)) % 4;
    car_est_vld[l] <= go;
    car_est_ch[l*MCD_CH_W+:MCD_CH_W] <= go ? c[MCD_CH_W-1:0] : MCD_CH_W'($urandom);
    car_est_rcnt[l*MCD_RCNT_W+:MCD_RCNT_W] <= r[MCD_RCNT_W-1:0];
    car_est_sym[l*MCD_FB_SYM_W+:MCD_FB_SYM_W] <= k[MCD_FB_SYM_W-1:0];
    car_est_freq[l*MCD_CFREQ_W+:MCD_CFREQ_W] <= freq;
    car_est_acq[l] <= go && returned;
    if (go) begin
      mf_model_est(l, c, r, k % 256, freq, int'(returned));
      estimates++;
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
      if (!active[c] || c == prev_ch[l] || cycle - last[c] < gap[c]) continue;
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
      drive_est(l, -1, 0);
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
      last_tok[ch] = cycle;
      if (ch == 0) sequence_step++;
    end
    if (ontime_next[ch]) flags = flags | 8;
    ontime_next[ch] = !ontime_next[ch];
    hdr = (ch << MCD_HDR_CH_LSB) | (epoch[ch] << MCD_HDR_EPOCH_LSB) | flags;

    // a hitless token on time with G = 16 gets an estimate that loads on the step item
    if (flags == 9 && gdelay[ch] == 16) begin
      plan_vld[ch]  = 1'b1;
      plan_sym[ch]  = symbols[ch];
      plan_freq[ch] = random_freq();
    end

    drive_est(l, ch, flags);
    if (flags & 2) begin
      rcnt[l][ch] = (rcnt[l][ch] + 1) % 4;
      count_lane[ch] = l;
      symbols[ch] = 0;
      items[ch] = 0;
      plan_vld[ch] = 1'b0;
      // the generated channels load their offset from symbol 0 of every flush
      if (gen_id[ch] >= 0) begin
        plan_vld[ch]  = 1'b1;
        plan_sym[ch]  = 0;
        plan_freq[ch] = -107374182;
      end
    end
    if (flags & 8) symbols[ch]++;

    if (gen_id[ch] >= 0) begin
      mf_gen_next(gen_id[ch], sample_i, sample_q);
    end else begin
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
    end
    if (cycle - last[ch] == 2) back_to_back++;
    tim_vld[l] <= 1'b1;
    tim_hdr[l*MCD_HDR_W+:MCD_HDR_W] <= hdr[MCD_HDR_W-1:0];
    tim_i[l*MCD_SW+:MCD_SW] <= sample_i[MCD_SW-1:0];
    tim_q[l*MCD_SW+:MCD_SW] <= sample_q[MCD_SW-1:0];
    last[ch]   = cycle;
    prev_ch[l] = ch;
    if (mf_model_item(
            l, hdr, sample_i, sample_q, fstep[ch], gdelay[ch], hb[ch], sps[ch], out_i, out_q
        ) < 0) begin
      fail($sformatf("stimulus error, channel %0d reads a bank never loaded", ch));
    end
    expected[l].push_back('{cycle + LATENCY + 1, hdr, out_i, out_q, gen_id[ch], items[ch],
                          mf_model_double_i(), mf_model_double_q()});
    items[ch]++;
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
      if (head.gen >= 0) begin
        mf_gen_output(head.gen, head.n, int'($signed(mf_i[l*MCD_SW+:MCD_SW])), int'($signed(
                      mf_q[l*MCD_SW+:MCD_SW])), head.dbl_i, head.dbl_q);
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
        // DECIM is read 6 cycles after the token enters and must hold until then
        if (active[ch] && kind[ch] == KIND_NONE && cycle - last_tok[ch] > 8) random_commit(ch);
      end
      cycle++;
      if (cycle > watchdog) fail("watchdog");
    end
  end

  function automatic int total(int which);
    int sum = 0;
    for (int l = 0; l < LANES; l++) begin
      case (which)
        0: sum += mf_model_loads(l);
        1: sum += mf_model_drops(l);
        2: sum += mf_model_discards(l);
        3: sum += mf_model_steps(l);
        4: sum += mf_model_replaced(l);
        5: sum += mf_model_step_flushes(l);
        6: sum += mf_model_both(l);
        7: sum += mf_model_carried(l);
        8: sum += mf_model_carried_pending(l);
        9: sum += mf_model_carried_applied(l);
        10: sum += mf_model_acq_outputs(l);
        11: sum += mf_model_acq_ends(l);
        13: sum += mf_model_droop_ends(l);
        14: sum += mf_model_acq_kept(l);
        15: sum += mf_model_acq_resumed_ends(l);
        default: sum += mf_model_acq_drops(l);
      endcase
    end
    return sum;
  endfunction

  task automatic clear_ports();
    tim_vld = '0;
    tim_hdr = '0;
    tim_i = '0;
    tim_q = '0;
    ctl_mf_load_vld = 1'b0;
    car_est_vld = '0;
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "mf_random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    mf_model_reset();

    clear_ports();
    ctl_mf_load_ch = '0;
    ctl_mf_load_rolloff = '0;
    ctl_mf_load_lane = '0;
    ctl_mf_fstep = '0;
    ctl_mf_gdelay = '0;
    ctl_hb = '0;
    ctl_sps = '0;
    next_bin = 0;
    car_est_ch = '0;
    car_est_rcnt = '0;
    car_est_sym = '0;
    car_est_freq = '0;
    car_est_acq = '0;
    rst_n = 1'b0;
    running = 1'b0;
    cycle = 0;
    errors = 0;
    checked = 0;
    tokens_out = 0;
    estimates = 0;
    same_cycle_estimates = 0;
    back_to_back = 0;
    left_lane_estimates = 0;
    run_cycles = 30000;
    commit_per_mille = 20;
    min_load_gap = LOAD_CYCLES;
    max_load_gap = 80;
    est_per_mille = 20;
    same_cycle_per_mille = 20;
    flush_est_per_mille = 100;
    wrong_tag_per_mille = 100;
    returned_per_mille = 0;
    hitless_share = 30;
    long_delay_share = 20;
    sequence_step = 0;
    for (int k = 0; k < 8; k++) sequence_outputs[k] = 0;
    for (int l = 0; l < LANES; l++) begin
      prev_ch[l]  = -1;
      left_vld[l] = 1'b0;
    end

    for (int c = 0; c < N; c++) begin
      epoch[c] = int'($urandom % 16);
      for (int l = 0; l < LANES; l++) rcnt[l][c] = 0;
      symbols[c] = 0;
      items[c] = 0;
      lane[c] = int'($urandom % LANES);
      rolloff[c] = random_range(5, 35);
      gap[c] = random_range(4, 16);
      last[c] = -100;
      last_tok[c] = -100;
      ontime_next[c] = $urandom % 2;
      suspended[c] = 1'b0;
      active[c] = 1'b1;
      kind[c] = KIND_NONE;
      gen_id[c] = -1;
      fstep[c] = 0;
      gdelay[c] = 0;
      hb[c] = 0;
      sps[c] = 0;
      plan_vld[c] = 1'b0;
      count_lane[c] = -1;
    end

    case (test)
      "mf_random": begin
        returned_per_mille = 200;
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
      "mf_crot_mer": begin
        // channel 0 at roll-off 0.05 on lane 0, channel 1 at 0.35 on lane 1
        run_cycles = 100000;
        commit_per_mille = 0;
        est_per_mille = 0;
        same_cycle_per_mille = 0;
        flush_est_per_mille = 0;
        wrong_tag_per_mille = 0;
        for (int c = 0; c < N; c++) active[c] = (c < 2);
        for (int c = 0; c < 2; c++) begin
          lane[c] = c;
          rolloff[c] = (c == 0) ? 5 : 35;
          gap[c] = 4;
          ontime_next[c] = 1'b1;
          gen_id[c] = c;
          mf_gen_init(c, seed, rolloff[c], 20.0, 0.025, 16384.0);
        end
      end
      "mf_est_load": begin
        run_cycles = 40000;
        commit_per_mille = 4;
        hitless_share = 0;
        est_per_mille = 40;
        same_cycle_per_mille = 100;
        wrong_tag_per_mille = 0;
        flush_est_per_mille = 0;
      end
      "mf_est_tag": begin
        run_cycles = 40000;
        commit_per_mille = 30;
        hitless_share = 60;
        est_per_mille = 60;
        wrong_tag_per_mille = 300;
      end
      "mf_est_flush": begin
        run_cycles = 40000;
        commit_per_mille = 40;
        hitless_share = 0;
        est_per_mille = 80;
        flush_est_per_mille = 500;
        wrong_tag_per_mille = 0;
      end
      "mf_est_hitless": begin
        run_cycles = 40000;
        commit_per_mille = 40;
        hitless_share = 100;
        est_per_mille = 100;
        wrong_tag_per_mille = 0;
        flush_est_per_mille = 0;
      end
      "mf_step": begin
        run_cycles = 60000;
        commit_per_mille = 40;
        hitless_share = 80;
        long_delay_share = 50;
        est_per_mille = 10;
        wrong_tag_per_mille = 0;
      end
      "mf_b2b": begin
        run_cycles = 30000;
        est_per_mille = 40;
        hitless_share = 50;
        for (int c = 0; c < N; c++) gap[c] = 2;
      end
      "mf_est_move": begin
        run_cycles = 40000;
        commit_per_mille = 40;
        est_per_mille = 40;
        flush_est_per_mille = 1000;
        wrong_tag_per_mille = 0;
        for (int c = 0; c < N; c++) gap[c] = 2;
      end
      "mf_acq_rolloff", "mf_acq_returned": begin
        // channels either side of the acquisition limit of 0.20
        run_cycles = 40000;
        commit_per_mille = 20;
        est_per_mille = 40;
        for (int c = 0; c < N; c++) active[c] = (c < 4);
        rolloff[0] = 19;
        rolloff[1] = 20;
        rolloff[2] = 5;
        rolloff[3] = 35;

        // half of the estimates returned by the range rule, the rest kept
        if (test == "mf_acq_returned") begin
          commit_per_mille = 10;
          est_per_mille = 60;
          wrong_tag_per_mille = 0;
          returned_per_mille = 500;
        end
      end
      "mf_acq_droop": begin
        // hb = 0 below 4 samples per symbol at several roll-offs, beside channels just outside
        run_cycles = 60000;
        commit_per_mille = 30;
        est_per_mille = 60;
        wrong_tag_per_mille = 50;
        returned_per_mille = 200;
        for (int c = 0; c < N; c++) active[c] = (c < 6);
        rolloff[0] = 20;
        rolloff[1] = 20;
        rolloff[2] = 5;
        rolloff[3] = 5;
        rolloff[4] = 20;
        rolloff[5] = 35;
        sps[1] = 147456;
        sps[2] = 163840;
        sps[3] = 262144;
        sps[4] = 147456;
        sps[5] = 262143;
        hb[4] = 1;
        for (int c = 1; c < 6; c++) begin
          ctl_hb[c*MCD_HB_W+:MCD_HB_W] = hb[c][MCD_HB_W-1:0];
          ctl_sps[c*MCD_SPS_W+:MCD_SPS_W] = sps[c][MCD_SPS_W-1:0];
        end
      end
      default: fail($sformatf("unknown test %s", test));
    endcase
    watchdog = run_cycles + 1000;

    // every channel starts with a flushing token on its lane
    for (int c = 0; c < N; c++) begin
      if (!active[c]) continue;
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
      rst_n   = 1'b0;
      clear_ports();
      for (int l = 0; l < LANES; l++) begin
        expected[l].delete();
        prev_ch[l]  = -1;
        left_vld[l] = 1'b0;
      end
      loads.delete();
      mf_model_reset();
      for (int c = 0; c < N; c++) begin
        last[c] = -100;
        for (int l = 0; l < LANES; l++) rcnt[l][c] = 0;
        symbols[c] = 0;
        items[c] = 0;
        plan_vld[c] = 1'b0;
        count_lane[c] = -1;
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
    $display(
        "%0d estimates (%0d in the cycle of their load item), %0d loads, %0d dropped, %0d discarded by a flush",
        estimates, same_cycle_estimates, total(0), total(1), total(2));
    $display("%0d estimates sent on the lane their channel left", left_lane_estimates);
    $display("%0d steps, %0d replaced by a token, %0d discarded by a flush, %0d on a load item",
             total(3), total(4), total(5), total(6));
    $display("%0d loads behind a hitless token, %0d with its step pending, %0d after its step",
             total(7), total(8), total(9));
    $display("%0d outputs of the acquisition design, %0d loads ending it, %0d drops keeping it",
             total(10), total(11), total(12));
    if (g_lane[0].dut.u_mf_chk.drops + g_lane[1].dut.u_mf_chk.drops != total(1)) begin
      fail($sformatf(
           "checker counted %0d drops, model %0d",
           g_lane[0].dut.u_mf_chk.drops + g_lane[1].dut.u_mf_chk.drops,
           total(
               1
           )
           ));
    end
    if (g_lane[0].dut.u_mf_chk.replaced + g_lane[1].dut.u_mf_chk.replaced != total(4)) begin
      fail("checker and model disagree on replaced steps");
    end
    case (test)
      "mf_random": begin
        if (mf_model_saturations() == 0) fail("no output saturated");
        if (total(0) == 0 || total(1) == 0 || total(3) == 0) fail("no load, drop or step");
        if (total(10) == 0 || total(11) == 0) fail("acquisition design never used or ended");
        if (total(14) == 0) fail("acquisition design never kept by a returned estimate");
      end
      "mf_bank_sequence": begin
        if (sequence_step != 7) fail($sformatf("sequence reached step %0d of 7", sequence_step));
        for (int k = 1; k < 8; k++) begin
          $display("channel 0 step %0d: %0d outputs", k, sequence_outputs[k]);
          if (sequence_outputs[k] < 100) fail($sformatf("too few outputs in step %0d", k));
        end
      end
      "mf_crot_mer": begin
        for (int c = 0; c < 2; c++) begin
          automatic real fixed = mf_gen_mer_fixed(c);
          automatic real dbl = mf_gen_mer_double(c);
          $display(
              "roll-off %0d: MER %.3f dB, double precision %.3f dB, loss %.4f dB over %0d symbols",
              rolloff[c], fixed, dbl, dbl - fixed, mf_gen_count(c));
          if (mf_gen_count(c) < 10000) fail("too few symbols measured");
          if (dbl - fixed > 0.05) fail("MER loss above 0.05 dB");
          if (dbl < 19.0) fail("double-precision MER below 19 dB, stimulus or load wrong");
        end
        if (total(0) != 2) fail("estimate not loaded");
      end
      "mf_est_load": begin
        if (total(0) < 50 || same_cycle_estimates == 0) fail("too few loads");
        if (total(1) != 0) fail("an estimate with its own tag was dropped");
      end
      "mf_est_tag": begin
        if (total(1) < 20) fail("too few drops");
        if (total(7) == 0) fail("no estimate loaded behind a hitless token");
        if (total(12) == 0) fail("no drop during the acquisition design");
      end
      "mf_est_hitless": begin
        if (total(1) != 0) fail("an estimate of the current restart was dropped");
        if (total(7) < 50 || total(8) < 5 || total(9) < 5)
          fail("too few estimates in flight across a hitless step");
      end
      "mf_est_flush": begin
        if (total(2) < 20) fail("too few estimates discarded by a flush");
      end
      "mf_step": begin
        if (total(3) < 50 || total(4) == 0 || total(5) == 0 || total(6) == 0)
          fail("step cases not all reached");
      end
      "mf_est_move": begin
        if (left_lane_estimates < 20 || total(2) < 20) fail("too few estimates on a left lane");
        if (total(1) != 0) fail("an estimate with its own tag was dropped");
      end
      "mf_acq_rolloff": begin
        if (total(11) < 20) fail("too few loads ending the acquisition design");
      end
      "mf_acq_returned": begin
        $display("%0d returned loads kept the acquisition design, %0d later loads ended it",
                 total(14), total(15));
        if (total(14) < 20 || total(15) < 20) fail("too few returned and following loads");
      end
      "mf_acq_droop": begin
        $display("%0d loads ending a compensated design", total(13));
        if (total(13) < 20) fail("too few loads ending a compensated design");
        for (int b = 0; b < 16; b++) begin
          if (mf_model_droop_outputs(0, b) + mf_model_droop_outputs(1, b) == 0)
            fail($sformatf("no output with the compensated design of bin %0d", b));
        end
      end
      "mf_b2b": begin
        $display("%0d items 2 cycles after the previous item of their channel", back_to_back);
        if (back_to_back < 1000 || total(0) == 0 || total(3) == 0)
          fail("too few back-to-back items");
      end
      default: begin
      end
    endcase
    if (errors != 0) fail($sformatf("%0d errors", errors));
    $display("%0d saturated, checked %0d outputs, %0d tokens out", mf_model_saturations(), checked,
             tokens_out);
    $display("TEST PASSED");
    $finish;
  end

endmodule
