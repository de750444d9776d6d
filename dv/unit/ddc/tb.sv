`timescale 1ns / 1ps

module tb;

  localparam integer N = `MCD_NUM_CHANNELS;
  localparam integer CH = 3;
  localparam integer LATENCY = 15;
  localparam integer GAIN_LATENCY = 4;
  localparam longint WATCHDOG = 6_000_000;

  import "DPI-C" function void ddc_ref_reset();
  import "DPI-C" function int ddc_ref_step(
    input int vld,
    input int in_i,
    input int in_q,
    input int stb,
    input int flush,
    input int restart,
    input int epoch,
    input int gate,
    input int unsigned freq,
    input int r,
    input int ch,
    output int hdr,
    output int out_i,
    output int out_q
  );
  import "DPI-C" function void ddc_ref_nco(
    input int unsigned theta,
    output int c,
    output int s
  );
  import "DPI-C" function int ddc_ref_shift(input int r);
  import "DPI-C" function void ddc_ref_gain_reset();
  import "DPI-C" function void ddc_ref_gain_item(
    input  int ch,
    input  int tok,
    input  int ctl_r,
    input  int in_i,
    input  int in_q,
    output int out_i,
    output int out_q
  );
  import "DPI-C" function void ddc_spur_clear();
  import "DPI-C" function void ddc_spur_push(
    input int re,
    input int im
  );
  import "DPI-C" function real ddc_spur_dbc(input int carrier_bin);

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // tuner under test
  logic in_vld = 1'b0;
  logic [15:0] in_i = '0;
  logic [15:0] in_q = '0;
  logic tok_stb = 1'b0;
  logic tok_flush = 1'b0;
  logic tok_restart = 1'b0;
  logic [3:0] tok_epoch = '0;
  logic dut_gate = 1'b1;
  logic [31:0] dut_freq = '0;
  logic [6:0] dut_r = 7'd2;

  // requested values, applied from the next driven cycle on
  logic gate = 1'b1;
  logic [31:0] ctl_freq = '0;
  logic [6:0] ctl_r = 7'd2;
  logic ddc_vld;
  logic [12:0] ddc_hdr;
  logic [17:0] ddc_i;
  logic [17:0] ddc_q;

  mcd_ddc #(
      .CH(CH)
  ) u_ddc (
      .clk(clk),
      .rst_n(rst_n),
      .in_vld(in_vld),
      .in_i(in_i),
      .in_q(in_q),
      .ctl_tok_stb(tok_stb),
      .ctl_tok_flush(tok_flush),
      .ctl_tok_restart(tok_restart),
      .ctl_tok_epoch(tok_epoch),
      .ctl_gate(dut_gate),
      .ctl_freq(dut_freq),
      .ctl_cic_r(dut_r),
      .ddc_vld(ddc_vld),
      .ddc_hdr(ddc_hdr),
      .ddc_i(ddc_i),
      .ddc_q(ddc_q)
  );

  // residual gain under test
  logic sched_vld = 1'b0;
  logic [12:0] sched_hdr = '0;
  logic [17:0] sched_i = '0;
  logic [17:0] sched_q = '0;
  logic [N*7-1:0] gain_cic_r;
  logic gain_vld;
  logic [12:0] gain_hdr;
  logic [17:0] gain_i;
  logic [17:0] gain_q;

  mcd_ddc_gain #(
      .NUM_CHANNELS(N)
  ) u_gain (
      .clk(clk),
      .rst_n(rst_n),
      .sched_vld(sched_vld),
      .sched_hdr(sched_hdr),
      .sched_i(sched_i),
      .sched_q(sched_q),
      .ctl_cic_r(gain_cic_r),
      .gain_vld(gain_vld),
      .gain_hdr(gain_hdr),
      .gain_i(gain_i),
      .gain_q(gain_q)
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

  // failure reporting
  string test_name;
  int errors = 0;

  task automatic fail(string why);
    $display("TEST FAILED: %s (cycle %0d)", why, cycle);
    $fatal(1, "%s", why);
  endtask

  initial begin
    #(2 * WATCHDOG);
    fail("watchdog");
  end

  // scoreboard of tuner items
  typedef struct {
    longint cyc;
    int hdr;
    int i;
    int q;
  } item_t;

  item_t ddc_exp[$];
  item_t gain_exp[$];
  int ddc_items = 0;
  int gain_items = 0;
  int tok_items = 0;
  int flush_items = 0;
  int restart_items = 0;
  int hitless_items = 0;

  function automatic int sx18(logic [17:0] v);
    return int'($signed(v));
  endfunction

  task automatic check_ddc();
    if (ddc_exp.size() > 0 && ddc_exp[0].cyc < cycle) fail("tuner item missing");
    if (ddc_vld) begin
      item_t e;
      if (ddc_exp.size() == 0) fail("unexpected tuner item");
      e = ddc_exp.pop_front();
      if (e.cyc != cycle) fail($sformatf("tuner item at cycle %0d, expected %0d", cycle, e.cyc));
      if (int'(ddc_hdr) != e.hdr || sx18(ddc_i) != e.i || sx18(ddc_q) != e.q)
        fail($sformatf(
             "tuner item %0d: hdr %h i %0d q %0d, expected hdr %h i %0d q %0d",
             ddc_items,
             ddc_hdr,
             sx18(
                 ddc_i
             ),
             sx18(
                 ddc_q
             ),
             e.hdr,
             e.i,
             e.q
             ));
      ddc_items++;
      if (ddc_hdr[0]) tok_items++;
      if (ddc_hdr[1]) flush_items++;
      if (ddc_hdr[2]) restart_items++;
      if (ddc_hdr[0] && !ddc_hdr[1]) hitless_items++;
    end
  endtask

  task automatic check_gain();
    if (gain_exp.size() > 0 && gain_exp[0].cyc < cycle) fail("gain item missing");
    if (gain_vld) begin
      item_t e;
      if (gain_exp.size() == 0) fail("unexpected gain item");
      e = gain_exp.pop_front();
      if (e.cyc != cycle) fail($sformatf("gain item at cycle %0d, expected %0d", cycle, e.cyc));
      if (int'(gain_hdr) != e.hdr || sx18(gain_i) != e.i || sx18(gain_q) != e.q)
        fail($sformatf(
             "gain item %0d: hdr %h i %0d q %0d, expected hdr %h i %0d q %0d",
             gain_items,
             gain_hdr,
             sx18(
                 gain_i
             ),
             sx18(
                 gain_q
             ),
             e.hdr,
             e.i,
             e.q
             ));
      gain_items++;
    end
  endtask

  // reset asserted between clock edges in mid-traffic, released on a driven cycle
  bit release_reset = 0;

  task automatic reset_mid_traffic();
    @(posedge clk);
    #0.3;
    rst_n = 1'b0;
    ddc_ref_reset();
    ddc_ref_gain_reset();
    ddc_exp.delete();
    gain_exp.delete();
    repeat (rnd_range(1, 5)) drive_ddc(chance(50), rnd_range(-32768, 32767), 0, 0, 0, 0, 0);
    release_reset = 1;
  endtask

  // one cycle of tuner input, with the reference stepped alongside
  // tuner items forwarded to the gain stage in the chained test
  bit chain_on = 0;
  int chain_r = 2;
  int chain_i[$];
  int chain_q[$];

  task automatic chain();
    if (gain_vld) begin
      chain_i.push_back(sx18(gain_i));
      chain_q.push_back(sx18(gain_q));
    end
    sched_vld = ddc_vld;
    sched_hdr = ddc_hdr;
    sched_i   = ddc_i;
    sched_q   = ddc_q;
    if (ddc_vld) begin
      int yi, yq;
      ddc_ref_gain_item(CH, int'(ddc_hdr[0]), chain_r, sx18(ddc_i), sx18(ddc_q), yi, yq);
      gain_exp.push_back('{cycle + GAIN_LATENCY, int'(ddc_hdr), yi, yq});
    end
  endtask

  task automatic drive_ddc(bit vld, int i, int q, bit stb, bit flush, bit restart, int epoch);
    int hdr, oi, oq;
    @(negedge clk);
    check_ddc();
    check_gain();
    if (chain_on) chain();
    if (release_reset) begin
      rst_n = 1'b1;
      release_reset = 0;
    end
    in_vld = vld;
    in_i = 16'(i);
    in_q = 16'(q);
    tok_stb = stb;
    tok_flush = flush;
    tok_restart = restart;
    tok_epoch = 4'(epoch);
    dut_gate = gate;
    dut_freq = ctl_freq;
    dut_r = ctl_r;
    if (rst_n && ddc_ref_step(
            int'(vld),
            i,
            q,
            int'(stb),
            int'(flush),
            int'(restart),
            epoch,
            int'(gate),
            ctl_freq,
            int'(ctl_r),
            CH,
            hdr,
            oi,
            oq
        ) != 0)
      ddc_exp.push_back('{cycle + LATENCY, hdr, oi, oq});
  endtask

  task automatic idle(int cycles);
    repeat (cycles) drive_ddc(0, 0, 0, 0, 0, 0, 0);
  endtask

  task automatic drain();
    repeat (LATENCY + 4) idle(1);
    if (ddc_exp.size() != 0 || gain_exp.size() != 0) fail("items left at the end");
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    ddc_ref_reset();
    ddc_ref_gain_reset();
    ddc_exp.delete();
    gain_exp.delete();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // stimulus for the cic tests
  int vld_percent = 70;
  int data_mode = 0;
  int epoch = 0;
  int tone_phase = 0;

  function automatic int sample_value(bit part);
    case (data_mode)
      0: return rnd_range(-32768, 32767);
      1: return part ? -32768 : -32768;
      2: return part ? 32767 : -32768;
      default: begin
        real a = 2.0 * 3.14159265358979 * real'(tone_phase) / 4294967296.0;
        int  v = part ? int'(30000.0 * $sin(a)) : int'(30000.0 * $cos(a));
        return v + rnd_range(-8, 8);
      end
    endcase
  endfunction

  // samples of the running channel, with a token on the first one taken
  // at or after start
  task automatic run(int cycles, bit tok = 0, bit flush = 0, bit restart = 0, int tok_lead = 0);
    bit pending = tok;
    for (int n = 0; n < cycles || pending; n++) begin
      bit vld = chance(vld_percent);
      bit stb = pending && vld && n >= tok_lead;
      int i = sample_value(0);
      int q = sample_value(1);
      drive_ddc(vld, i, q, stb, stb && flush, stb && restart, epoch);
      if (stb) begin
        pending = 0;
        gate = 1'b0;
      end
      if (vld && (!gate || stb)) tone_phase += int'(ctl_freq);
    end
  endtask

  // a commit changes the committed set some cycles before its token
  task automatic commit(int unsigned freq, int r, bit flush);
    int lead = rnd_range(1, 64);
    ctl_freq = freq;
    ctl_r = 7'(r);
    epoch = (epoch + 1) % 16;
    run(lead, 1, flush, 0, lead);
  endtask

  task automatic restart(bit with_commit, int unsigned freq, int r);
    if (with_commit) begin
      ctl_freq = freq;
      ctl_r = 7'(r);
      epoch = (epoch + 1) % 16;
    end
    run(0, 1, 1, 1, 0);
  endtask

  task automatic gate_for(int cycles);
    gate = 1'b1;
    run(cycles);
  endtask

  function automatic int unsigned rnd_freq();
    return rnd();
  endfunction

  function automatic int rnd_ratio(bit any);
    int list[6] = '{2, 3, 7, 8, 33, 64};
    return any ? rnd_range(2, 64) : list[rnd_range(0, 5)];
  endfunction

  task automatic cic_test(int r, bit random_r, int cycles, bit with_reset = 0);
    longint stop = cycle + cycles;
    int cur_r = r;
    gate = 1'b1;
    idle(10);
    commit(rnd_freq(), cur_r, 1);
    run(200 * cur_r);
    while (cycle < stop) begin
      int ev = rnd_range(0, 7);
      data_mode   = rnd_range(0, 3);
      vld_percent = chance(30) ? 100 : rnd_range(20, 95);
      case (ev)
        0: commit(ctl_freq + rnd_range(-20000, 20000), cur_r, 0);
        1: begin
          if (random_r) cur_r = rnd_ratio(1);
          commit(rnd_freq(), cur_r, 1);
        end
        2: begin
          gate_for(rnd_range(1, 300));
          restart(0, 0, cur_r);
        end
        3: begin
          gate_for(rnd_range(1, 300));
          if (random_r) cur_r = rnd_ratio(1);
          restart(1, rnd_freq(), cur_r);
        end
        4: begin
          // hitless token swallowed by a gate before its output item
          commit(ctl_freq + rnd_range(-1000, 1000), cur_r, 0);
          gate_for(rnd_range(1, 100));
          restart(0, 0, cur_r);
        end
        5: begin
          // flush right after the token point, same ratio
          commit(ctl_freq, cur_r, 1);
          commit(rnd_freq(), cur_r, 1);
        end
        6: gate_for(rnd_range(1, 50));
        7: begin
          if (with_reset) begin
            // the channel comes back disabled and is enabled by a flush
            reset_mid_traffic();
            gate = 1'b1;
            run(rnd_range(0, 100));
            if (random_r) cur_r = rnd_ratio(1);
            commit(rnd_freq(), cur_r, 1);
          end
        end
        default: ;
      endcase
      gate = 1'b0;
      run(rnd_range(20, 40) * cur_r);
    end
    drain();
    if (hitless_items == 0 || flush_items == 0 || restart_items == 0)
      fail($sformatf(
           "flags not covered: hitless %0d flush %0d restart %0d",
           hitless_items,
           flush_items,
           restart_items
           ));
    $display("%0d tuner items checked (%0d tok, %0d hitless, %0d flush, %0d restart)", ddc_items,
             tok_items, hitless_items, flush_items, restart_items);
  endtask

  // tuner set against the set the test made active
  task automatic check_active(int unsigned freq, int r, string where);
    if (u_ddc.ddc_freq_q != freq || int'(u_ddc.ddc_r_q) != r ||
        int'(u_ddc.ddc_shift_q) != ddc_ref_shift(r))
      fail($sformatf(
           "%s: FREQ %h R %0d shift %0d, expected FREQ %h R %0d shift %0d",
           where,
           u_ddc.ddc_freq_q,
           u_ddc.ddc_r_q,
           u_ddc.ddc_shift_q,
           freq,
           r,
           ddc_ref_shift(r)
           ));
  endtask

  // A commit is decided while the channel is gated, and the restart that ends
  // the gate comes before the commit point. The restart keeps the epoch and the
  // active set, and the commit's own flushing token loads the new set.
  task automatic restart_keep_test(int rounds);
    int ratios[12] = '{44, 11, 44, 5, 2, 5, 64, 3, 2, 64, 7, 8};
    int unsigned act_freq;
    int act_r = ratios[0];
    chain_on = 1;
    gate = 1'b1;
    idle(10);
    act_freq = rnd_freq();
    chain_r = act_r;
    gain_cic_r[CH*7+:7] = 7'(act_r);
    commit(act_freq, act_r, 1);
    run(rnd_range(20, 60) * act_r);
    for (int k = 0; k < rounds; k++) begin
      int new_r = k + 1 < 12 ? ratios[k+1] : rnd_ratio(1);
      int unsigned new_freq = act_freq + 32'(rnd_range(-(1 << 27), 1 << 27));
      data_mode   = rnd_range(0, 3);
      vld_percent = chance(30) ? 100 : rnd_range(20, 95);

      // decision during the gate
      gate = 1'b1;
      run(rnd_range(1, 200));
      ctl_freq = new_freq;
      ctl_r = 7'(new_r);
      chain_r = new_r;
      gain_cic_r[CH*7+:7] = 7'(new_r);
      run(rnd_range(0, 100));

      // restart segment on the old set
      restart(0, 0, 0);
      idle(1);
      check_active(act_freq, act_r, "after the restart");
      run(rnd_range(2, 60) * act_r);
      check_active(act_freq, act_r, "before the commit point");

      // commit point
      commit(new_freq, new_r, 1);
      idle(1);
      check_active(new_freq, new_r, "after the commit point");
      act_freq = new_freq;
      act_r = new_r;
      run(rnd_range(20, 60) * act_r);
    end
    idle(GAIN_LATENCY + 2);
    drain();
    chain_on = 0;
    chain_i.delete();
    chain_q.delete();
    if (restart_items < rounds || flush_items < 2 * rounds + 1)
      fail($sformatf("flags not covered: flush %0d restart %0d", flush_items, restart_items));
    $display("%0d restarts before a decided commit, %0d tuner and %0d gain items checked", rounds,
             ddc_items, gain_items);
  endtask

  // nco spurs over coherent frequencies FREQ = k 2^32 / n
  task automatic spur_test();
    int ks[8] = '{1, 77, 2731, 8191, 4096, 6144, 2560, 448};
    int n = 16384;
    real worst = -400.0;
    for (int t = 0; t < 9; t++) begin
      int k = t < 8 ? ks[t] : 300007;
      int size = t < 8 ? n : (1 << 20);
      int unsigned freq = t < 8 ? int'(k) * (32'd1 << 18) : int'(k) * 32'd4096;
      int unsigned theta = 0;
      real dbc;
      ddc_spur_clear();
      ctl_freq = freq;
      ctl_r = 7'd8;
      epoch = (epoch + 1) % 16;
      drive_ddc(1, 0, 0, 1, 1, 0, epoch);
      gate = 1'b0;
      repeat (3) drive_ddc(1, 0, 0, 0, 0, 0, epoch);
      for (int m = 0; m < size; m++) begin
        int c, s;
        drive_ddc(1, 0, 0, 0, 0, 0, epoch);
        ddc_ref_nco(theta, c, s);
        if (int'($signed(u_ddc.ddc_cos_s4)) != c || int'($signed(u_ddc.ddc_sin_s4)) != s)
          fail($sformatf(
               "nco sample %0d at phase %h: %0d %0d, expected %0d %0d",
               m,
               theta,
               $signed(
                   u_ddc.ddc_cos_s4
               ),
               $signed(
                   u_ddc.ddc_sin_s4
               ),
               c,
               s
               ));
        ddc_spur_push(c, s);
        theta += freq;
      end
      dbc = ddc_spur_dbc(k);
      $display("nco FREQ %08h over %0d samples: largest spur %0.1f dBc", freq, size, dbc);
      if (dbc > -90.0) fail($sformatf("nco spur %0.1f dBc at FREQ %08h", dbc, freq));
      if (dbc > worst) worst = dbc;
      gate = 1'b1;
      idle(LATENCY + 2);
    end
    $display("worst nco spur %0.1f dBc", worst);
  endtask

  // every phase the table and the correction can see, against the reference
  task automatic table_test();
    int unsigned freq = 32'd1 << 15;
    int unsigned theta = 0;
    ctl_freq = freq;
    ctl_r = 7'd64;
    epoch = (epoch + 1) % 16;
    drive_ddc(1, 0, 0, 1, 1, 0, epoch);
    gate = 1'b0;
    repeat (3) drive_ddc(1, 0, 0, 0, 0, 0, epoch);
    for (int m = 0; m < (1 << 17); m++) begin
      int c, s;
      drive_ddc(1, 0, 0, 0, 0, 0, epoch);
      ddc_ref_nco(theta, c, s);
      if (int'($signed(u_ddc.ddc_cos_s4)) != c || int'($signed(u_ddc.ddc_sin_s4)) != s)
        fail($sformatf(
             "nco phase %h: %0d %0d, expected %0d %0d",
             theta,
             $signed(
                 u_ddc.ddc_cos_s4
             ),
             $signed(
                 u_ddc.ddc_sin_s4
             ),
             c,
             s
             ));
      theta += freq;
    end
    gate = 1'b1;
    idle(LATENCY + 2);
    $display("%0d nco phases checked", 1 << 17);
  endtask

  // overall dc gain of tuner and residual gain against double precision,
  // with a tone at +FREQ that the tuner must move to zero
  task automatic dc_gain_test();
    int rs[6] = '{2, 3, 5, 8, 33, 64};
    chain_on = 1;
    for (int t = 0; t < 6; t++) begin
      int r = rs[t];
      int unsigned freq = (t % 2) ? 32'h0F00_0000 : 32'hF123_4567;
      real amp = 25000.0;
      real err_max = 0.0;
      int unsigned phase = 0;
      int items;
      ctl_freq = freq;
      ctl_r = 7'(r);
      chain_r = r;
      for (int k = 0; k < N; k++) gain_cic_r[k*7+:7] = 7'(r);
      epoch = (epoch + 1) % 16;
      chain_i.delete();
      chain_q.delete();
      for (int m = 0; m < 12 * r; m++) begin
        real a = 2.0 * 3.14159265358979 * real'(phase) / 4294967296.0;
        int  i = int'(amp * $cos(a));
        int  q = int'(amp * $sin(a));
        bit  first = (m == 0);
        drive_ddc(1, i, q, first, first, 0, epoch);
        gate = 1'b0;
        phase += freq;
      end
      gate = 1'b1;
      idle(LATENCY + GAIN_LATENCY + 2);
      items = chain_i.size();
      for (int k = 6; k < items; k++) begin
        real ei = real'(chain_i[k]) - 2.0 * amp;
        real eq = real'(chain_q[k]);
        if (ei < 0) ei = -ei;
        if (eq < 0) eq = -eq;
        if (ei > err_max) err_max = ei;
        if (eq > err_max) err_max = eq;
      end
      $display("R %0d FREQ %08h: %0d items, dc error at most %0.1f LSB", r, freq, items, err_max);
      if (items < 10) fail($sformatf("too few items at R %0d", r));
      if (err_max > 4.0) fail($sformatf("dc gain error %0.1f LSB at R %0d", err_max, r));
    end
    chain_on = 0;
  endtask

  // residual gain stage alone with random lane items
  task automatic gain_test(int cycles);
    int ch_epoch[N];
    bit ch_seen [N];
    for (int k = 0; k < N; k++) begin
      ch_epoch[k] = rnd_range(0, 15);
      ch_seen[k] = 0;
      gain_cic_r[k*7+:7] = 7'(rnd_ratio(1));
    end
    for (int n = 0; n < cycles; n++) begin
      bit vld;
      int ch, hdr, xi, xq, yi, yq;
      bit tok;
      @(negedge clk);
      check_gain();
      if (chance(2)) begin
        int k = rnd_range(0, N - 1);
        gain_cic_r[k*7+:7] = 7'(rnd_ratio(chance(50)));
      end
      vld = chance(60);
      ch  = rnd_range(0, N - 1);
      tok = vld && (!ch_seen[ch] || chance(8));
      if (tok) ch_epoch[ch] = (ch_epoch[ch] + 1) % 16;
      hdr = (ch << 8) | (ch_epoch[ch] << 4) | (rnd_range(0, 7) << 1) | int'(tok);
      case (rnd_range(
          0, 3
      ))
        0: begin
          xi = rnd_range(-131072, 131071);
          xq = rnd_range(-131072, 131071);
        end
        1: begin
          xi = rnd_range(-100, 100);
          xq = rnd_range(-100, 100);
        end
        2: begin
          xi = chance(50) ? 131071 : -131072;
          xq = chance(50) ? 131071 : -131072;
        end
        default: begin
          xi = rnd_range(-70000, 70000);
          xq = rnd_range(-70000, 70000);
        end
      endcase
      sched_vld = vld;
      sched_hdr = 13'(hdr);
      sched_i   = 18'(xi);
      sched_q   = 18'(xq);
      if (vld) begin
        ch_seen[ch] = 1;
        ddc_ref_gain_item(ch, int'(tok), int'(gain_cic_r[ch*7+:7]), xi, xq, yi, yq);
        gain_exp.push_back('{cycle + GAIN_LATENCY, hdr, yi, yq});
      end
    end
    @(negedge clk);
    check_gain();
    sched_vld = 1'b0;
    repeat (GAIN_LATENCY + 2) begin
      @(negedge clk);
      check_gain();
    end
    if (gain_exp.size() != 0) fail("gain items left at the end");
    $display("%0d gain items checked", gain_items);
  endtask

  initial begin
    int seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "";
    void'($value$plusargs("seed=%d", seed));
    rng_state = 32'h9E37_79B9 ^ seed;
    if (rng_state == 0) rng_state = 1;
    for (int k = 0; k < N; k++) gain_cic_r[k*7+:7] = 7'd2;
    do_reset();
    case (test_name)
      "ddc_nco_spur": spur_test();
      "ddc_cic_r2": cic_test(2, 0, 60000);
      "ddc_cic_r8": cic_test(8, 0, 80000);
      "ddc_cic_r64": cic_test(64, 0, 300000);
      "ddc_cic_rand": cic_test(5, 1, 300000);
      "ddc_reset": cic_test(4, 1, 200000, 1);
      "ddc_nco_table": table_test();
      "ddc_dc_gain": dc_gain_test();
      "ddc_gain": gain_test(40000);
      "ddc_restart_keep": restart_keep_test(40);
      default: fail($sformatf("unknown test '%s'", test_name));
    endcase
    $display("TEST PASSED");
    $finish;
  end

endmodule
