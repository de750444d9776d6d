module tb;

  `include "mcd_defs.vh"
  `include "mcd_ctl_defs.vh"

  localparam integer NUM_CHANNELS = `MCD_NUM_CHANNELS;
  localparam integer NUM_LANES = `MCD_NUM_LANES;
  localparam integer N = NUM_CHANNELS;
  localparam integer L = NUM_LANES;
  localparam integer DEPTH = (N > 8) ? 32 : ((N > 4) ? 16 : 8);
  localparam integer WAIT_BOUND = 2 * DEPTH;
  localparam integer HOLD_SPAN = 8;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg [N-1:0] ddc_vld = '0;
  reg [N*MCD_HDR_W-1:0] ddc_hdr = '0;
  reg [N*MCD_SW-1:0] ddc_i = '0;
  reg [N*MCD_SW-1:0] ddc_q = '0;
  reg [N-1:0] ctl_lane = '0;
  reg [N*MCD_HOLD_W-1:0] ctl_hold_w = '0;
  wire [L-1:0] sched_vld;
  wire [L*MCD_HDR_W-1:0] sched_hdr;
  wire [L*MCD_SW-1:0] sched_i;
  wire [L*MCD_SW-1:0] sched_q;
  wire [N-1:0] sched_ovf;

  mcd_sched #(
      .NUM_CHANNELS(N),
      .NUM_LANES(L)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .ddc_vld(ddc_vld),
      .ddc_hdr(ddc_hdr),
      .ddc_i(ddc_i),
      .ddc_q(ddc_q),
      .ctl_lane(ctl_lane),
      .ctl_hold_w(ctl_hold_w),
      .sched_vld(sched_vld),
      .sched_hdr(sched_hdr),
      .sched_i(sched_i),
      .sched_q(sched_q),
      .sched_ovf(sched_ovf)
  );

  always #1 clk = ~clk;

  // test configuration per channel
  // channel mix of one run
  class mix_t;
    bit on[N];
    int r[N];
    int w[N];
    int lane[N];
    int phase[N];

    function void clear();
      for (int c = 0; c < N; c++) begin
        on[c] = 0;
        r[c] = 64;
        w[c] = 7;
        lane[c] = 0;
        phase[c] = 0;
      end
    endfunction

    function void add(int c, int rate, int hold, int ln, int ph);
      on[c] = 1;
      r[c] = rate;
      w[c] = hold;
      lane[c] = (L > 1) ? ln : 0;
      phase[c] = ph;
    endfunction

    // ceil(4096 / R) per channel and lane, as admission counts it
    function bit admitted();
      int load[2];
      load[0] = 0;
      load[1] = 0;
      for (int c = 0; c < N; c++) begin
        if (!on[c]) continue;
        if (r[c] * w[c] < HOLD_SPAN) return 0;
        load[lane[c]] += (4096 + r[c] - 1) / r[c];
      end
      return load[0] <= MCD_LOAD_LIMIT && load[1] <= MCD_LOAD_LIMIT;
    endfunction

    function void random_mix(int lanes);
      int rs[13] = '{2, 3, 4, 5, 6, 8, 10, 12, 16, 24, 32, 48, 64};
      clear();
      for (int c = 0; c < N; c++) begin
        for (int tries = 0; tries < 20; tries++) begin
          int rate = rs[$urandom_range(0, 12)];
          add(c, rate, $urandom_range(2, 7), $urandom_range(0, lanes - 1), $urandom_range(
              0, rate - 1));
          if (admitted()) break;
          on[c] = 0;
        end
      end
    endfunction
  endclass

  mix_t mix = new;

  // ctl_hold_w as the controller drives it, -1 follows the mix
  int hold_drive[N];
  bit restart_next[N];
  int restart_after[N];
  bit token_offers;

  real gap_prob;
  bit allow_ovf;
  bit check_flat;
  string test_name;
  int seed;

  // reference model state
  typedef struct {
    int arrival;
    int seq;
    bit tok;
    bit restart;
    int w;
    bit [MCD_SW-1:0] q;
    bit [3:0] epoch;
  } item_t;
  item_t model_q[N][$];
  int model_lane_of[N][$];
  int grant_times[N][$];
  int model_w_act[N];
  int next_seq[N];
  int expect_seq[N];
  bit first_done[N];
  int out_grants[N][$];
  int cyc;
  int samp;
  int max_occ[N];
  int occ_start[N];
  int max_wait[N];
  int n_out;
  int n_drop;
  bit ovf_expect[N];
  bit model_dropping[N];
  bit model_dropped_tok[N];

  // expected lane outputs, two cycles behind the model grant
  bit exp_vld[3][L];
  int exp_ch[3][L];
  item_t exp_item[3][L];

  function automatic void fail(string why);
    $display("TEST FAILED: %s (cycle %0d)", why, cyc);
    $fatal(1, "TEST FAILED");
  endfunction

  function automatic int weff(int w);
    return (w <= 1) ? 1 : w;
  endfunction

  function automatic bit model_eligible(int c, int ln, int t);
    int cnt;
    if (model_q[c].size() == 0) return 0;
    if (model_lane_of[c][0] != ln) return 0;
    cnt = 0;
    foreach (grant_times[c][k]) begin
      if (grant_times[c][k] == t - 1) return 0;
      if (grant_times[c][k] >= t - 7) cnt++;
    end
    return cnt < weff(model_w_act[c]);
  endfunction

  // model grant for cycle cyc, oldest eligible head, ties to the lower channel
  function automatic void model_step();
    int best;
    for (int ln = 0; ln < L; ln++) begin
      best = -1;
      for (int c = 0; c < N; c++) begin
        if (model_eligible(c, ln, cyc)) begin
          if (best < 0 || model_q[c][0].arrival < model_q[best][0].arrival) best = c;
        end
      end
      exp_vld[0][ln] = (best >= 0);
      exp_ch[0][ln]  = best;
      if (best >= 0) begin
        exp_item[0][ln] = model_q[best][0];
        if (cyc - model_q[best][0].arrival > max_wait[best])
          max_wait[best] = cyc - model_q[best][0].arrival;
        if (model_q[best][0].tok) model_w_act[best] = mix.w[best];
        void'(model_q[best].pop_front());
        void'(model_lane_of[best].pop_front());
        grant_times[best].push_back(cyc);
        if (grant_times[best].size() > 8) void'(grant_times[best].pop_front());
      end
    end
  endfunction

  // compare the lane outputs with the model and check them on their own
  function automatic void check_outputs();
    for (int ln = 0; ln < L; ln++) begin
      bit vld = sched_vld[ln];
      bit [MCD_HDR_W-1:0] hdr = sched_hdr[ln*MCD_HDR_W+:MCD_HDR_W];
      int ch = hdr[MCD_HDR_CH_LSB+:MCD_CH_W];
      int grant_cyc = cyc - 2;
      int cnt;
      if (exp_vld[2][ln] && !vld)
        fail($sformatf("lane %0d idle while channel %0d eligible", ln, exp_ch[2][ln]));
      if (!exp_vld[2][ln] && vld)
        fail($sformatf("lane %0d item of channel %0d with no eligible channel", ln, ch));
      if (!vld) continue;
      if (ch != exp_ch[2][ln])
        fail($sformatf("lane %0d granted channel %0d, oldest eligible is %0d", ln, ch, exp_ch[2][ln]
             ));
      if (sched_i[ln*MCD_SW+:MCD_SW] != MCD_SW'(exp_item[2][ln].seq))
        fail($sformatf(
             "channel %0d item %0d expected, got %0d",
             ch,
             exp_item[2][ln].seq,
             sched_i[ln*MCD_SW+:MCD_SW]
             ));
      if (exp_item[2][ln].seq < expect_seq[ch] || (!allow_ovf && exp_item[2][ln].seq != expect_seq[ch]))
        fail($sformatf(
             "channel %0d item %0d out of order, %0d expected",
             ch,
             exp_item[2][ln].seq,
             expect_seq[ch]
             ));
      if (sched_q[ln*MCD_SW+:MCD_SW] != exp_item[2][ln].q)
        fail($sformatf("channel %0d sample corrupted", ch));
      if (hdr[MCD_HDR_TOK] != exp_item[2][ln].tok)
        fail($sformatf("channel %0d header corrupted", ch));
      if (hdr[MCD_HDR_EPOCH_LSB+:MCD_EPOCH_W] != exp_item[2][ln].epoch) fail("epoch corrupted");
      if (hdr[MCD_HDR_FLUSH] != (exp_item[2][ln].tok || exp_item[2][ln].restart))
        fail("flush flag corrupted");
      if (hdr[MCD_HDR_RESTART] != exp_item[2][ln].restart) fail("restart flag corrupted");
      if (!allow_ovf && cyc - 2 - exp_item[2][ln].arrival > WAIT_BOUND)
        fail($sformatf(
             "channel %0d waited %0d cycles, bound %0d",
             ch,
             cyc - 2 - exp_item[2][ln].arrival,
             WAIT_BOUND
             ));
      expect_seq[ch] = exp_item[2][ln].seq + 1;
      // holdoff from the output times alone
      cnt = 0;
      foreach (out_grants[ch][k]) begin
        if (out_grants[ch][k] == grant_cyc - 1)
          fail($sformatf("channel %0d granted in consecutive cycles", ch));
        if (out_grants[ch][k] >= grant_cyc - 7) cnt++;
      end
      if (exp_item[2][ln].seq > 1 && cnt >= weff(exp_item[2][ln].w) && !exp_item[2][ln].tok)
        fail($sformatf(
             "channel %0d holdoff rule 2 violated, %0d grants in 7 cycles, w %0d",
             ch,
             cnt,
             exp_item[2][ln].w
             ));
      out_grants[ch].push_back(grant_cyc);
      if (out_grants[ch].size() > 8) void'(out_grants[ch].pop_front());
      n_out++;
    end
  endfunction

  // one cycle of tuner-like input
  function automatic void drive_inputs(bit active);
    bit tv;
    tv = active && ($urandom_range(0, 9999) >= int'(gap_prob * 10000.0));
    for (int c = 0; c < N; c++) begin
      bit v = 0;
      bit [MCD_HDR_W-1:0] hdr;
      if (tv && mix.on[c] && ((samp + mix.phase[c]) % mix.r[c] == 0)) v = 1;
      // restart a few offers after a drop, as the controller does behind its gate
      if (v && restart_after[c] >= 0) begin
        if (restart_after[c] == 0) restart_next[c] = 1;
        restart_after[c]--;
      end
      ddc_vld[c] <= v;
      hdr = '0;
      hdr[MCD_HDR_CH_LSB+:MCD_CH_W] = c;
      hdr[MCD_HDR_EPOCH_LSB+:MCD_EPOCH_W] = 4'(c + 1);
      if (!first_done[c]) begin
        hdr[MCD_HDR_TOK]   = 1'b1;
        hdr[MCD_HDR_FLUSH] = 1'b1;
      end else if (restart_next[c]) begin
        hdr[MCD_HDR_FLUSH]   = 1'b1;
        hdr[MCD_HDR_RESTART] = 1'b1;
      end
      if (first_done[c] && token_offers && $urandom_range(0, 7) == 0) begin
        hdr[MCD_HDR_TOK]   = 1'b1;
        hdr[MCD_HDR_FLUSH] = 1'b1;
      end
      if (v) begin
        first_done[c]   = 1;
        restart_next[c] = 0;
      end
      ddc_hdr[c*MCD_HDR_W+:MCD_HDR_W] <= hdr;
      ddc_i[c*MCD_SW+:MCD_SW] <= MCD_SW'(next_seq[c]);
      ddc_q[c*MCD_SW+:MCD_SW] <= MCD_SW'($urandom);
      ctl_lane[c] <= mix.lane[c][0];
      ctl_hold_w[c*MCD_HOLD_W+:MCD_HOLD_W] <= 3'((hold_drive[c] < 0) ? mix.w[c] : hold_drive[c]);
      if (v) next_seq[c]++;
    end
    if (tv) samp++;
  endfunction

  // take in the items offered in this cycle, as the buffers do, dropping every
  // offer after a drop up to a restart item, which takes any dropped tok
  function automatic void model_push();
    for (int c = 0; c < N; c++) begin
      item_t it;
      bit [MCD_HDR_W-1:0] hdr = ddc_hdr[c*MCD_HDR_W+:MCD_HDR_W];
      if (ovf_expect[c] != sched_ovf[c])
        fail($sformatf("channel %0d overflow pulse %0d, model %0d", c, sched_ovf[c], ovf_expect[c]
             ));
      ovf_expect[c] = 0;
      if (!ddc_vld[c]) continue;
      if (occ_start[c] >= DEPTH || (model_dropping[c] && !hdr[MCD_HDR_RESTART])) begin
        if (!allow_ovf) fail($sformatf("channel %0d buffer overflow under admitted load", c));
        ovf_expect[c] = 1;
        n_drop++;
        model_dropping[c] = 1;
        model_dropped_tok[c] |= hdr[MCD_HDR_TOK];
        if (restart_after[c] < 0 && !restart_next[c]) restart_after[c] = $urandom_range(0, 3);
        continue;
      end
      it.arrival = cyc;
      it.seq = int'(ddc_i[c*MCD_SW+:MCD_SW]);
      it.tok = hdr[MCD_HDR_TOK] || model_dropped_tok[c];
      model_dropping[c] = 0;
      model_dropped_tok[c] = 0;
      it.restart = hdr[MCD_HDR_RESTART];
      it.w = mix.w[c];
      it.q = ddc_q[c*MCD_SW+:MCD_SW];
      it.epoch = hdr[MCD_HDR_EPOCH_LSB+:MCD_EPOCH_W];
      model_q[c].push_back(it);
      model_lane_of[c].push_back(mix.lane[c]);
      if (model_q[c].size() > max_occ[c]) max_occ[c] = model_q[c].size();
      if (check_flat && model_q[c].size() > 1)
        fail($sformatf("channel %0d elastic growth to %0d", c, model_q[c].size()));
    end
  endfunction

  // model, checks and stimulus, once per cycle while the model runs
  bit model_on = 0;
  bit traffic_on = 0;

  always @(posedge clk) begin
    if (model_on) begin
      // outputs seen at this edge belong to the grant two cycles back
      for (int ln = 0; ln < L; ln++) begin
        exp_vld[2][ln]  = exp_vld[1][ln];
        exp_ch[2][ln]   = exp_ch[1][ln];
        exp_item[2][ln] = exp_item[1][ln];
        exp_vld[1][ln]  = exp_vld[0][ln];
        exp_ch[1][ln]   = exp_ch[0][ln];
        exp_item[1][ln] = exp_item[0][ln];
      end
      check_outputs();
      for (int c = 0; c < N; c++) occ_start[c] = model_q[c].size();
      model_step();
      model_push();
      drive_inputs(traffic_on);
      cyc++;
    end
  end

  task automatic cycles(int count, bit active);
    @(negedge clk);
    traffic_on = active;
    repeat (count) @(negedge clk);
  endtask

  task automatic reset_all();
    @(negedge clk);
    model_on = 0;
    traffic_on = 0;
    rst_n = 1'b0;
    ddc_vld = '0;
    repeat (3) @(negedge clk);
    for (int c = 0; c < N; c++) begin
      model_q[c].delete();
      model_lane_of[c].delete();
      grant_times[c].delete();
      out_grants[c].delete();
      model_w_act[c] = 7;
      next_seq[c] = 0;
      expect_seq[c] = 0;
      first_done[c] = 0;
      ovf_expect[c] = 0;
      model_dropping[c] = 0;
      model_dropped_tok[c] = 0;
      restart_after[c] = -1;
    end
    for (int k = 0; k < 3; k++) for (int ln = 0; ln < L; ln++) exp_vld[k][ln] = 0;
    samp = 0;
    rst_n = 1'b1;
    model_on = 1;
  endtask

  task automatic clear_cfg();
    mix.clear();
    for (int c = 0; c < N; c++) begin
      hold_drive[c]    = -1;
      restart_next[c]  = 0;
      restart_after[c] = -1;
    end
    token_offers = 0;
    gap_prob = 0.0;
    allow_ovf = 0;
    check_flat = 0;
  endtask

  task automatic add_ch(int c, int r, int w, int ln, int phase);
    mix.add(c, r, w, ln, phase);
  endtask

  // run traffic, then drain and require empty buffers
  task automatic run_traffic(int count);
    cycles(count, 1);
    cycles(2 * N * DEPTH + 40, 0);
    for (int c = 0; c < N; c++) begin
      if (model_q[c].size() != 0) fail($sformatf("channel %0d not drained", c));
      if (expect_seq[c] != next_seq[c] && !allow_ovf)
        fail($sformatf("channel %0d delivered %0d of %0d items", c, expect_seq[c], next_seq[c]));
    end
  endtask

  task automatic report();
    int mo = 0;
    int mw = 0;
    for (int c = 0; c < N; c++) begin
      if (max_occ[c] > mo) mo = max_occ[c];
      if (max_wait[c] > mw) mw = max_wait[c];
    end
    $display("%s: %0d items out, %0d dropped, largest occupancy %0d, longest wait %0d cycles",
             test_name, n_out, n_drop, mo, mw);
  endtask

  initial begin
    int watchdog;
    if (!$value$plusargs("test=%s", test_name)) test_name = "sched_random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cyc = 0;
    n_out = 0;
    n_drop = 0;
    for (int c = 0; c < N; c++) begin
      max_occ[c]  = 0;
      max_wait[c] = 0;
    end
    clear_cfg();

    case (test_name)
      "sched_random": begin
        for (int run = 0; run < 6; run++) begin
          begin
            clear_cfg();
            mix.random_mix(L);
          end
          gap_prob = (run % 2 == 0) ? 0.0 : 0.2;
          reset_all();
          run_traffic(4000);
        end
      end
      "sched_reset_mid": begin
        // reset with items in every stage, then run on
        for (int run = 0; run < 3; run++) begin
          begin
            clear_cfg();
            mix.random_mix(L);
          end
          reset_all();
          cycles(700 + 13 * run, 1);
          reset_all();
          run_traffic(1500);
        end
      end
      "sched_lane_move": begin
        // channels move lanes behind a gap in their input, as a lane move gates them
        if (L < 2) fail("needs two lanes");
        clear_cfg();
        mix.random_mix(2);
        reset_all();
        cycles(500, 1);
        for (int move = 0; move < 12; move++) begin
          int c = $urandom_range(0, N - 1);
          if (!mix.on[c]) continue;
          mix.on[c] = 0;
          cycles(300, 1);
          mix.lane[c] = 1 - mix.lane[c];
          if (!mix.admitted()) mix.lane[c] = 1 - mix.lane[c];
          first_done[c] = 0;
          mix.on[c] = 1;
          cycles(400, 1);
        end
        run_traffic(200);
      end
      "sched_r2_alone": begin
        clear_cfg();
        add_ch(N - 1, 2, 4, L - 1, 1);
        check_flat = 1;
        reset_all();
        run_traffic(10000);
      end
      "sched_commit_w": begin
        // ctl_hold_w follows the controller: its reset value until the enabling commit is
        // classified, the committed w from then on, and no token at a restart
        clear_cfg();
        add_ch(0, 8, 2, 0, 3);
        add_ch(N - 1, 2, 4, L - 1, 1);
        mix.on[N-1] = 0;
        hold_drive[N-1] = MCD_CTL_HOLD_RESET;
        reset_all();
        cycles(200, 1);
        hold_drive[N-1] = -1;
        cycles(50, 1);
        mix.on[N-1] = 1;
        cycles(3000, 1);

        // restart behind a gate, the committed w stays
        mix.on[N-1] = 0;
        cycles(120, 1);
        restart_next[N-1] = 1;
        mix.on[N-1] = 1;
        cycles(3000, 1);

        // new w from classification while items of the old set still wait
        for (int k = 0; k < 4; k++) begin
          int r_new;
          int w_new;
          r_new = (mix.r[N-1] == 2) ? 4 : 2;
          w_new = (r_new == 2) ? 4 : 2;
          hold_drive[N-1] = w_new;
          cycles(50, 1);
          mix.r[N-1] = r_new;
          mix.w[N-1] = w_new;
          first_done[N-1] = 0;
          hold_drive[N-1] = -1;
          cycles(1000, 1);
        end
        run_traffic(100);
      end
      "sched_fault11": begin
        // every phase of the R = 4 and R = 8 channels against the R = 2 one
        for (int p4 = 0; p4 < 4; p4++) begin
          for (int p8 = 0; p8 < 8; p8++) begin
            for (int order = 0; order < 2; order++) begin
              clear_cfg();
              if (order == 0) begin
                add_ch(0, 2, 4, 0, 0);
                add_ch(1, 4, 2, 0, p4);
                add_ch(2, 8, 2, 0, p8);
              end else begin
                add_ch(N - 1, 2, 4, 0, 0);
                add_ch(N - 2, 4, 2, 0, p4);
                add_ch(N - 3, 8, 2, 0, p8);
              end
              reset_all();
              run_traffic(600);
            end
          end
        end
      end
      "sched_worst_align": begin
        // no-slack channels on the highest numbers, the rest R = 64 on one phase
        for (int p = 0; p < 8; p++) begin
          clear_cfg();
          for (int c = 0; c < N - 2; c++) add_ch(c, 64, 2, 0, (p == 0) ? 0 : $urandom_range(0, 63));
          add_ch(N - 2, 4, 2, 0, p % 4);
          add_ch(N - 1, 2, 4, 0, p % 2);
          while (!mix.admitted()) begin
            for (int c = 0; c < N - 2; c++) begin
              if (mix.on[c]) begin
                mix.on[c] = 0;
                break;
              end
            end
          end
          gap_prob = (p >= 6) ? 0.05 : 0.0;
          reset_all();
          run_traffic(3000);
        end
      end
      "sched_fast_slow": begin
        // one 40 Msym/s channel with sixteen 0.1 Msym/s channels on lane 0
        if (N < 17) fail("needs 17 channels");
        for (int p = 0; p < 4; p++) begin
          clear_cfg();
          for (int c = 0; c < 16; c++) add_ch(c, 64, 7, 0, (p < 2) ? 0 : $urandom_range(0, 63));
          add_ch(16, 2, 4, 0, p % 2);
          if (!mix.admitted()) fail("mix not admitted");
          reset_all();
          run_traffic(3000);
        end
      end
      "sched_overflow": begin
        // more than a lane can take, every drop must be reported, with tokens
        // among the offers and a restart a few offers after a drop
        clear_cfg();
        allow_ovf = 1;
        token_offers = 1;
        // five channels keep every wait below the 128-cycle compare window
        for (int c = 0; c < 5; c++) add_ch(c, 4, 2, 0, c % 4);
        reset_all();
        run_traffic(3000);
        if (n_drop == 0) fail("no overflow under overload");
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    report();
    $display("TEST PASSED");
    $finish;
  end

  // cycle watchdog
  initial begin
    #(2 * 400000);
    $display("TEST FAILED: watchdog");
    $fatal(1, "watchdog");
  end

endmodule
