  // commit, admission and restart tests

  set_t cmt_model[N];
  int cmt_en[N];
  int epoch_model[N];
  int load_model[2];

  // admission timing: requests start two cycles apart in write order, each
  // write's bits in ascending channel order; the outcome shows from start + 5
  longint adm_next_start = 0;
  longint req_start[N];
  longint req_t[N];

  // commit point: first sample accepted from max(t + 64, start + 12)
  function automatic longint cp_cycle(input int ch);
    return (req_t[ch] + 64 > req_start[ch] + 12) ? req_t[ch] + 64 : req_start[ch] + 12;
  endfunction

  function automatic void adm_schedule(input longint t, input logic [N-1:0] req);
    longint s;
    s = (t + 1 > adm_next_start) ? t + 1 : adm_next_start;
    for (int ch = 0; ch < N; ch++) begin
      if (req[ch]) begin
        req_start[ch] = s;
        req_t[ch] = t;
        s = s + 2;
        adm_next_start = s;
      end
    end
  endfunction

  task automatic model_reset();
    for (int i = 0; i < N; i++) begin
      cmt_model[i] = bring_up(0);
      cmt_model[i].sync_en = 0;
      cmt_en[i] = 0;
      epoch_model[i] = 0;
    end
    load_model[0] = 0;
    load_model[1] = 0;
    adm_next_start = 0;
  endtask

  function automatic logic [31:0] status_reason(input logic [31:0] s);
    return (s >> 8) & 7;
  endfunction

  // expected outcome of a COMMIT write, channels in ascending order against the model loads
  task automatic commit_expect(input logic [N-1:0] mask, input set_t sets[N], input int busy[N],
                               output logic [N-1:0] req, output int reason[N], output int lds[2]);
    lds = load_model;
    req = 0;
    for (int ch = 0; ch < N; ch++) begin
      reason[ch] = -1;
      if (mask[ch]) begin
        if (busy[ch]) reason[ch] = 4;
        else begin
          req[ch] = 1;
          reason[ch] = admit(sets[ch], cmt_model[ch], cmt_en[ch], lds);
          if (reason[ch] == 0) begin
            apply_load(sets[ch], cmt_model[ch], cmt_en[ch], lds);
          end
        end
      end
    end
  endtask

  // outcome of a COMMIT write in cycle t, each channel read when it becomes visible
  task automatic commit_outcome(input longint t, input logic [N-1:0] mask, input logic [N-1:0] req,
                                input set_t sets[N], input int reason[N], input int lds[2]);
    logic [31:0] v;
    adm_schedule(t, req);
    for (int ch = 0; ch < N; ch++) begin
      if (mask[ch]) begin
        longint vis;
        vis = req[ch] ? req_start[ch] + 5 : t + 2;
        if (cyc < vis - 2) read_at(ch_addr(ch, C_STATUS), vis, v);
        else rd(ch_addr(ch, C_STATUS), v);
        check(status_reason(v) == (reason[ch] < 0 ? 0 : reason[ch]),
              $sformatf("channel %0d refusal reason %0d, expected %0d", ch, status_reason(v),
                        reason[ch]));
        if (req[ch]) begin
          check(v[6] == (reason[ch] == 0), $sformatf(
                "channel %0d STATUS.BUSY %0d with reason %0d", ch, v[6], reason[ch]));
        end
        rd(ch_addr(ch, C_EVENT), v);
        check(v[0] == (reason[ch] != 0), $sformatf("channel %0d EVENT.REFUSED %0d", ch, v[0]));
        if (reason[ch] != 0) wr(ch_addr(ch, C_EVENT), 32'h1);
        if (reason[ch] == 0) begin
          cmt_model[ch] = sets[ch];
          cmt_en[ch] = !sets[ch].off;
          epoch_model[ch] = (epoch_model[ch] + 1) % 16;
        end
      end
    end
    load_model = lds;
    expect_rd(R_LANE0_LOAD, lds[0], "LANE0_LOAD");
    if (L > 1) expect_rd(R_LANE1_LOAD, lds[1], "LANE1_LOAD");
  endtask

  // commit a set of channels, each with its set already written, and check the outcome
  task automatic commit_check(input logic [N-1:0] mask, input set_t sets[N], input int busy[N],
                              output longint t, output int reason[N]);
    logic err;
    logic [N-1:0] req;
    int lds[2];
    commit_expect(mask, sets, busy, req, reason, lds);
    apb_write(R_COMMIT, mask, 4'hF, t, err);
    check(!err, "pslverr on COMMIT");
    commit_outcome(t, mask, req, sets, reason, lds);
  endtask

  // single-channel commit with a check of the commit point
  task automatic commit_one(input int ch, input set_t s, output stb_t e, output longint t);
    set_t sets[N];
    int busy[N];
    int reason[N];
    longint exp_idx, exp_cyc;
    for (int i = 0; i < N; i++) busy[i] = 0;
    sets[ch] = s;
    write_set(ch, s);
    stb_log.delete();
    commit_check(1 << ch, sets, busy, t, reason);
    check(reason[ch] == 0, "commit_one refused");
    wait_stb(ch, 400, e);
    exp_idx = first_idx_from(cp_cycle(ch));
    check(e.idx == exp_idx, $sformatf("commit point %0d, expected %0d", e.idx, exp_idx));
    exp_cyc = acc_cycle[exp_idx] + 3;
    check(e.cyc == exp_cyc, $sformatf("strobe in cycle %0d, expected %0d", e.cyc, exp_cyc));
    check(e.epoch == epoch_model[ch], $sformatf("token epoch %0d expected %0d", e.epoch,
                                                 epoch_model[ch]));
  endtask

  task automatic complete(input int ch, input stb_t e);
    logic [31:0] v;
    bit tok;
    tok = tuner_tok(e);
    idle($urandom_range(60, 5));
    send_item(ch, tok, e.restart, e.epoch);
    idle(3);
    rd(ch_addr(ch, C_STATUS), v);
    check(v[6] == 0, "busy after the token left the demapper");
    check(v[3:0] == e.epoch, "STATUS.EPOCH after completion");
    rd(ch_addr(ch, C_EVENT), v);
    check(v[1] == 1, "EVENT.EPOCH after completion");
    wr(ch_addr(ch, C_EVENT), 32'h3F);
  endtask

  task automatic check_loads_before(input int ch, input longint before_cyc, input set_t s);
    int found;
    found = 0;
    foreach (load_log[i]) begin
      if (load_log[i].ch == ch) begin
        found++;
        check(load_log[i].cyc < before_cyc, "matched-filter load after the token");
        check(load_log[i].rolloff == s.rolloff && load_log[i].lane == s.lane,
              "matched-filter load content");
      end
    end
    check(found == 1, $sformatf("%0d matched-filter loads for one commit", found));
    load_log.delete();
  endtask

  function automatic set_t fast_set(input int r, input int lane);
    set_t s;
    s = bring_up(lane);
    s.r = r; s.hb = 0; s.sps = (r == 2) ? 5 * 65536 : 4 * 65536;
    return s;
  endfunction

  task automatic test_admit();
    set_t sets[N];
    set_t s;
    int busy[N];
    int reason[N];
    longint t;
    stb_t e;
    logic [31:0] v;
    model_reset();
    for (int i = 0; i < N; i++) busy[i] = 0;
    gap_pct = 10;

    // range refusals on channel 0
    for (int k = 0; k < 12; k++) begin
      s = bring_up(0);
      case (k)
        0: s.r = 1;
        1: s.r = 65;
        2: s.hb = 5;
        3: s.sps = 135300;
        4: s.sps = 327681;
        5: s.rolloff = 4;
        6: s.rolloff = 36;
        7: s.md = 3;
        8: s.lane = (L == 1) ? 1 : 0;
        9: begin s.r = 2; s.hb = 0; s.sps = 321126; end  // just above fs / 10
        10: begin s.r = 64; s.hb = 4; s.sps = 4 * 65536 + 1; end  // below fs / 4000
        default: s.r = 0;
      endcase
      if (k == 8 && L > 1) continue;
      sets[0] = s;
      write_set(0, s);
      commit_check(1, sets, busy, t, reason);
      check(reason[0] == 3, $sformatf("range case %0d not refused by the model", k));
    end

    // the spacing rule is implied by the symbol rate range, so its border is accepted
    s = fast_set(2, 0);
    check(admit(s, cmt_model[0], 0, load_model) == 0, "spacing border model");
    sets[0] = s;
    write_set(0, s);
    load_log.delete();
    commit_check(1, sets, busy, t, reason);
    check(reason[0] == 0, "spacing border refused");

    // busy while the token is in flight, also for MODE.OFF
    busy[0] = 1;
    commit_check(1, sets, busy, t, reason);
    s.off = 1;
    sets[0] = s;
    write_set(0, s);
    commit_check(1, sets, busy, t, reason);
    wait_stb(0, 400, e);
    check_loads_before(0, e.cyc, fast_set(2, 0));
    complete(0, e);
    busy[0] = 0;

    // lane load: R = 2 holds 2048, a second one does not fit
    s = fast_set(2, 0);
    sets[1] = s;
    write_set(1, s);
    commit_check(2, sets, busy, t, reason);
    check(reason[1] == 1, "second R = 2 channel not refused for load");

    // disable channel 0, then two commits race for the capacity left
    s = fast_set(2, 0);
    s.off = 1;
    sets[0] = s;
    write_set(0, s);
    commit_check(1, sets, busy, t, reason);
    idle(80);
    rd(ch_addr(0, C_STATUS), v);
    check(v[7] == 0 && v[6] == 0, "channel 0 enabled or busy after MODE.OFF");
    for (int ch = 1; ch < N && ch < 8; ch++) begin
      sets[ch] = fast_set((ch < 4) ? 4 : 8, 0);
      write_set(ch, sets[ch]);
    end
    // 3 x 1024 fits, the fourth 1024 does not, the 512 ones do before_cyc the limit
    commit_check((N >= 8) ? 8'hFE : 8'h0E, sets, busy, t, reason);
    check(reason[1] == 0 && reason[2] == 0 && reason[3] == 0, "race lost by a lower channel");
    idle(100);

    // a commit that sets MODE.OFF skips the range checks
    s = fast_set(2, 0);
    s.r = 1;
    s.off = 1;
    s.md = 3;
    sets[5] = s;
    write_set(5, s);
    check(admit(s, cmt_model[5], cmt_en[5], load_model) == 0, "off model");
    check(!cmt_en[5], "channel 5 expected disabled");
    commit_check(1 << 5, sets, busy, t, reason);
    check(reason[5] == 0, "MODE.OFF refused");
  endtask

  task automatic test_commit_timing();
    stb_t e;
    longint t;
    set_t s;
    logic [31:0] v;
    model_reset();
    for (int k = 0; k < 6; k++) begin
      int ch;
      ch = $urandom_range(N - 1);
      gap_pct = (k == 0) ? 0 : $urandom_range(90);
      s = bring_up(0);
      s.rolloff = 5 + $urandom_range(30);
      s.r = 8 + $urandom_range(20);
      if (cmt_en[ch]) s.freq = s.freq ^ 32'h0100_0000;
      check(ctl_gate[ch] == !cmt_en[ch], "gate of a disabled channel");
      load_log.delete();
      commit_one(ch, s, e, t);
      check(e.flush && !e.restart, "flags of a flushing commit");
      check_loads_before(ch, e.cyc, s);
      @(negedge clk);
      check(!ctl_gate[ch], "gate after the commit point");
      check(ctl_cic_r[ch*7+:7] == s.r && ctl_freq[ch*32+:32] == s.freq, "committed set");
      rd(ch_addr(ch, C_STATUS), v);
      check(v[6] && v[7], "busy and enabled before the token left");
      rd(ch_addr(ch, C_CMT_LO), v);
      check(v == e.idx[31:0], "CMT_IDX");
      complete(ch, e);
      check(ctl_hold_w[ch*3+:3] == holdw(s), $sformatf("hold_w %0d, expected %0d",
                                                       ctl_hold_w[ch*3+:3], holdw(s)));
    end

    // a long gap in tvalid around t + 64
    begin
      int ch;
      ch = 0;
      s = bring_up(0);
      s.r = 40;
      gap_pct = 0;
      write_set(ch, s);
      fork
        commit_one(ch, s, e, t);
        begin
          idle(50);
          gap_pct = 100;
          idle(40);
          gap_pct = 0;
        end
      join
      complete(ch, e);
    end
  endtask

  task automatic test_commit_queue();
    logic [N-1:0] masks[3];
    logic [11:0] addr[$];
    logic [31:0] data[$];
    longint t[$];
    set_t sets[N];
    int reason[N];
    int lds[2];
    stb_t e[N];
    longint exp_idx;
    logic [31:0] v;
    model_reset();
    gap_pct = 20;

    // a six-channel write, then two writes that arrive while it is evaluated
    masks[0] = 'hDB;
    masks[1] = 'h04;
    masks[2] = 'h20;
    for (int ch = 0; ch < 8; ch++) begin
      sets[ch] = bring_up(0);
      sets[ch].r = 16 + 2 * ch;
      sets[ch].rolloff = 5 + 3 * ch;
      write_set(ch, sets[ch]);
    end

    // expected outcomes in write order, ascending within a write
    lds = load_model;
    for (int w = 0; w < 3; w++) begin
      for (int ch = 0; ch < N; ch++) begin
        if (masks[w][ch]) begin
          reason[ch] = admit(sets[ch], cmt_model[ch], cmt_en[ch], lds);
          check(reason[ch] == 0, $sformatf("channel %0d refused by the model", ch));
          apply_load(sets[ch], cmt_model[ch], cmt_en[ch], lds);
        end
      end
    end

    for (int w = 0; w < 3; w++) begin
      addr.push_back(R_COMMIT);
      data.push_back(32'(masks[w]));
    end
    stb_log.delete();
    apb_write_seq(addr, data, t);
    for (int w = 0; w < 3; w++) adm_schedule(t[w], masks[w]);

    // outcomes in write order, each from its own start
    for (int w = 0; w < 3; w++) begin
      for (int ch = 0; ch < N; ch++) begin
        if (masks[w][ch]) begin
          if (cyc < req_start[ch] + 3) read_at(ch_addr(ch, C_STATUS), req_start[ch] + 5, v);
          else rd(ch_addr(ch, C_STATUS), v);
          check(status_reason(v) == reason[ch], $sformatf(
                "channel %0d of write %0d refusal reason %0d", ch, w, status_reason(v)));
          check(v[6] == 1 && v[3:0] == 0, $sformatf(
                "channel %0d of write %0d STATUS %08h before its token", ch, w, v));
          rd(ch_addr(ch, C_EVENT), v);
          check(v[0] == 0, $sformatf("channel %0d of write %0d EVENT.REFUSED", ch, w));
          cmt_model[ch] = sets[ch];
          cmt_en[ch] = 1;
          epoch_model[ch] = (epoch_model[ch] + 1) % 16;
        end
      end
    end
    load_model = lds;
    expect_rd(R_LANE0_LOAD, lds[0], "LANE0_LOAD");

    // every request here starts well before t + 52, so each write keeps its own
    // commit point at t + 64
    for (int w = 0; w < 3; w++) begin
      for (int ch = 0; ch < N; ch++) begin
        if (masks[w][ch]) begin
          wait_stb(ch, 400, e[ch]);
          exp_idx = first_idx_from(cp_cycle(ch));
          check(e[ch].idx == exp_idx, $sformatf(
                "channel %0d of write %0d commit point %0d, expected %0d", ch, w, e[ch].idx,
                exp_idx));
          check(e[ch].cyc == acc_cycle[exp_idx] + 3, $sformatf(
                "channel %0d strobe in cycle %0d, expected %0d", ch, e[ch].cyc,
                acc_cycle[exp_idx] + 3));
          check(e[ch].epoch == epoch_model[ch], $sformatf("channel %0d token epoch %0d", ch,
                                                          e[ch].epoch));
          check(e[ch].flush && !e[ch].restart, $sformatf("channel %0d token flags", ch));
          rd(ch_addr(ch, C_STATUS), v);
          check(v[6] && v[7], $sformatf("channel %0d busy and enabled before the token left", ch));
          rd(ch_addr(ch, C_CMT_LO), v);
          check(v == e[ch].idx[31:0], $sformatf("channel %0d CMT_IDX", ch));
        end
      end
    end

    for (int ch = 0; ch < 8; ch++) complete(ch, e[ch]);
  endtask

  task automatic test_hitless();
    stb_t e;
    longint t;
    set_t s, base;
    logic [31:0] v;
    model_reset();
    gap_pct = 20;
    base = bring_up(0);
    commit_one(2, base, e, t);
    complete(2, e);

    for (int k = 0; k < 6; k++) begin
      logic [31:0] old;
      longint df;
      bit exp_hit;
      old = cmt_model[2].freq;
      s = cmt_model[2];
      case (k)
        0: df = 600000;
        1: df = 671088;
        2: df = -671088;
        3: df = -671089;
        4: df = 671089;
        default: df = -12345;
      endcase
      s.freq = old + 32'(df);
      if (k == 5) begin
        wr(ch_addr(2, C_LOOP), 32'h0040_8687);
      end
      exp_hit = hitless_ok(s, old) && k != 5;
      commit_one(2, s, e, t);
      check(e.flush == !exp_hit, $sformatf("case %0d flush %0d, expected hitless %0d", k,
                                           e.flush, exp_hit));
      check(ctl_mf_gdelay[2*8+:8] == mf_gdelay(s), $sformatf("G %0d, expected %0d",
                                                            ctl_mf_gdelay[2*8+:8], mf_gdelay(s)));
      check(ctl_mf_fstep[2*32+:32] == (exp_hit ? mf_fstep(s, old) : 0), $sformatf(
            "coarse step %0d, expected %0d", $signed(ctl_mf_fstep[2*32+:32]), $signed(
            exp_hit ? mf_fstep(s, old) : 0)));
      if (exp_hit) begin
        int h;
        // busy until the item H = G / 2 + 2 after the token item has left the demapper
        h = mf_gdelay(s) / 2 + 2;
        idle(5);
        send_item(2, 1, 0, e.epoch);
        for (int i = 0; i < h; i++) begin
          rd(ch_addr(2, C_STATUS), v);
          check(v[6] == 1, $sformatf("busy cleared after %0d of %0d items", i, h));
          check(v[3:0] == e.epoch, "epoch not shown at the hitless token");
          send_item(2, 0, 0, e.epoch);
        end
        idle(2);
        rd(ch_addr(2, C_STATUS), v);
        check(v[6] == 0, "busy after H items");
        wr(ch_addr(2, C_EVENT), 32'h3F);
        void'(tuner_tok(e));
      end else begin
        complete(2, e);
      end
      if (k == 5) cmt_model[2] = s;
    end

    // worked values: the bring-up set has G = 13 and a +1000 step of 32000, and a
    // product with exactly half an lsb rounds away from zero
    check(ctl_mf_gdelay[2*8+:8] == 13 || cmt_model[2].sps != 4 * 65536,
          "G of the bring-up set");
    base = bring_up(0);
    base.sps = 4 * 65536 + 1;
    commit_one(4, base, e, t);
    complete(4, e);
    for (int k = 0; k < 3; k++) begin
      logic [31:0] exp_mf;
      s = cmt_model[4];
      case (k)
        0: begin s.freq = s.freq + 32'd4096; exp_mf = 131073; end
        1: begin s.freq = s.freq - 32'd4096; exp_mf = -131073; end
        default: begin s.freq = s.freq + 32'd4095; exp_mf = 131040; end
      endcase
      commit_one(4, s, e, t);
      check(!e.flush, "worked step not hitless");
      check(ctl_mf_fstep[4*32+:32] == exp_mf, $sformatf("worked step %0d: coarse %0d", k,
                                                        $signed(ctl_mf_fstep[4*32+:32])));
      check(ctl_mf_gdelay[4*8+:8] == 13, $sformatf("worked G %0d", ctl_mf_gdelay[4*8+:8]));
      void'(tuner_tok(e));
      idle(5);
      send_item(4, 1, 0, e.epoch);
      // H = 13 / 2 + 2 items after the token item
      for (int i = 0; i < 8; i++) begin
        if (i == 7) begin
          rd(ch_addr(4, C_STATUS), v);
          check(v[6] == 1, "busy cleared before the worked H");
        end
        send_item(4, 0, 0, e.epoch);
      end
      idle(2);
      rd(ch_addr(4, C_STATUS), v);
      check(v[6] == 0, "busy after the worked step");
      cmt_model[4] = s;
    end

    // group delay over the admitted range
    for (int k = 0; k < 10; k++) begin
      s = bring_up(0);
      s.r = $urandom_range(4, 64);
      s.hb = $urandom_range(0, 4);
      s.sps = $urandom_range(135301, 327680);
      if (p_q16(s) > 4000 * 65536) continue;
      commit_one(3, s, e, t);
      check(ctl_mf_gdelay[3*8+:8] == mf_gdelay(s), $sformatf(
            "G %0d, expected %0d", ctl_mf_gdelay[3*8+:8], mf_gdelay(s)));
      complete(3, e);
      check(ctl_hold_w[3*3+:3] == holdw(s), $sformatf("hold_w %0d, expected %0d",
                                                      ctl_hold_w[3*3+:3], holdw(s)));
    end
  endtask

  task automatic test_shadow();
    stb_t e;
    longint t;
    set_t a, b;
    logic [31:0] loop_a, loop_b, sync_a, sync_b, eq_a, eq_b, agc_a, agc_b;
    logic [11:0] addrs[$];
    logic [31:0] datas[$];
    longint ts[$];
    logic err;
    model_reset();
    gap_pct = 30;
    a = bring_up(0);
    b = bring_up(0);
    b.freq = 32'h1234_5678; b.r = 16; b.hb = 2; b.sps = 3 * 65536; b.md = 1; b.rolloff = 35;
    b.sync_t = 27;
    loop_a = 32'h0011_2233; loop_b = 32'h0044_5566;
    sync_a = 32'hA5A5_0F0F; sync_b = 32'h5A5A_F0F0;
    eq_a = 32'h0000_0155; eq_b = 32'h0000_00AA;
    agc_a = 32'h000A_1234; agc_b = 32'h0005_4321;
    write_set(4, a);
    wr(ch_addr(4, C_LOOP), loop_a);
    wr(ch_addr(4, C_SYNC), sync_a);
    wr(ch_addr(4, C_EQ), eq_a);
    wr(ch_addr(4, C_AGC), agc_a);
    stb_log.delete();

    // shadow writes from the access right after the commit on
    apb_write(R_COMMIT, 1 << 4, 4'hF, t, err);
    write_set(4, b);
    wr(ch_addr(4, C_LOOP), loop_b);
    wr(ch_addr(4, C_SYNC), sync_b);
    wr(ch_addr(4, C_EQ), eq_b);
    wr(ch_addr(4, C_AGC), agc_b);
    wait_stb(4, 400, e);
    check(e.idx == first_idx_from(t + 64), "commit point");
    repeat (3) begin
      check(ctl_freq[4*32+:32] == a.freq && ctl_cic_r[4*7+:7] == a.r && ctl_hb[4*3+:3] == a.hb &&
            ctl_sps[4*20+:20] == a.sps && ctl_mod[4*2+:2] == a.md && ctl_loop[4*32+:32] == loop_a &&
            ctl_sync[4*32+:32] == sync_a && ctl_eq[4*32+:32] == eq_a &&
            ctl_agc[4*32+:32] == agc_a && ctl_sync_en[4] == a.sync_en &&
            ctl_sync_t[4*6+:6] == a.sync_t, "committed set changed by a shadow write");
      // more writes while the token is in flight
      wr(ch_addr(4, C_FREQ), $urandom);
      wr(ch_addr(4, C_FREQ), b.freq);
    end
    expect_rd(ch_addr(4, C_FREQ), b.freq, "shadow FREQ");
    expect_rd(ch_addr(4, C_LOOP), loop_b, "shadow LOOP");
    void'(tuner_tok(e));
    send_item(4, 1, 0, e.epoch);
    idle(4);

    // the next commit carries the new set
    apb_write(R_COMMIT, 1 << 4, 4'hF, t, err);
    wait_stb(4, 400, e);
    check(ctl_freq[4*32+:32] == b.freq && ctl_cic_r[4*7+:7] == b.r && ctl_hb[4*3+:3] == b.hb &&
          ctl_sps[4*20+:20] == b.sps && ctl_mod[4*2+:2] == b.md && ctl_loop[4*32+:32] == loop_b &&
          ctl_sync[4*32+:32] == sync_b && ctl_eq[4*32+:32] == eq_b && ctl_agc[4*32+:32] == agc_b &&
          ctl_sync_t[4*6+:6] == b.sync_t, "next commit does not carry the shadow set");
    check(e.epoch == 2, "epoch of the second commit");

    // queued requests keep their banks while the shadow moves on
    void'(tuner_tok(e));
    send_item(4, 1, 0, e.epoch);
    idle(4);
    a.freq = 32'h1357_9BDF;
    for (int ch = 5; ch < 8; ch++) write_set(ch, a);
    stb_log.delete();
    apb_write(R_COMMIT, 32'h0000_00E0, 4'hF, t, err);
    addrs.delete();
    datas.delete();
    addrs.push_back(ch_addr(7, C_FREQ));
    datas.push_back(32'h0000_0000);
    addrs.push_back(ch_addr(7, C_FREQ));
    datas.push_back(32'h2468_ACE0);
    addrs.push_back(ch_addr(6, C_DECIM));
    datas.push_back(decim_val(16, 2, 3 * 65536));
    apb_write_seq(addrs, datas, ts);
    check(ts[1] <= t + 6, "second write missed the frozen bank of channel 7");
    wr(ch_addr(7, C_FREQ), 32'hFFFF_FF11, 4'b0001);
    expect_rd(ch_addr(7, C_FREQ), 32'h2468_AC11, "shadow FREQ after a partial write");
    expect_rd(ch_addr(7, C_DECIM), decim_val(a.r, a.hb, a.sps), "shadow DECIM after a bank move");
    expect_rd(ch_addr(6, C_DECIM), decim_val(16, 2, 3 * 65536), "shadow DECIM of channel 6");
    for (int ch = 5; ch < 8; ch++) begin
      wait_stb(ch, 400, e);
      check(ctl_freq[ch*32+:32] == a.freq && ctl_cic_r[ch*7+:7] == a.r, $sformatf(
            "channel %0d committed set changed by a later write", ch));
    end
  endtask

  task automatic test_restart();
    stb_t e, r;
    longint t, d;
    set_t s;
    logic [31:0] v;
    int ch;
    model_reset();
    gap_pct = 25;
    ch = N - 1;
    s = bring_up(0);
    commit_one(ch, s, e, t);
    complete(ch, e);

    // output drop: gate before_cyc half, a commit merged into the restart
    out_half[ch] = 0;
    pulse_drop(ch, 0);
    @(negedge clk);
    check(ctl_gate[ch], "gate after out_drop");
    rd(ch_addr(ch, C_STATUS), v);
    check(v[11], "STATUS.GATED");
    s.rolloff = 30;
    write_set(ch, s);
    stb_log.delete();
    apb_write(R_COMMIT, 1 << ch, 4'hF, t, v[0]);
    epoch_model[ch]++;
    idle(150);
    check(stb_log.size() == 0, "token placed while gated");
    @(posedge clk);
    #0.1;
    out_half[ch] = 1;
    d = cyc;
    wait_stb(ch, 400, r);
    check(r.idx == first_idx_from(d + 64), $sformatf("restart point %0d, expected %0d", r.idx,
                                                     first_idx_from(d + 64)));
    check(r.restart && r.flush && r.epoch == 2, "restart flags of a merged commit");
    rd(ch_addr(ch, C_RST_LO), v);
    check(v == r.idx[31:0], "RST_IDX");
    rd(ch_addr(ch, C_CMT_LO), v);
    check(v == r.idx[31:0], "CMT_IDX of a merged commit");
    @(negedge clk);
    check(!ctl_gate[ch], "gate after the restart");

    // drops of symbols still in flight start no second drop
    pulse_drop(ch, 0);
    @(negedge clk);
    check(!ctl_gate[ch], "gate from a drop before the restart item");
    complete(ch, r);

    // elastic overflow: restart without a commit keeps the epoch
    ovf_pulse_log.delete();
    @(posedge clk);
    #0.1;
    sched_ovf[ch] = 1;
    d = cyc;
    @(posedge clk);
    #0.1;
    sched_ovf[ch] = 0;
    @(negedge clk);
    @(negedge clk);
    check(ovf_pulse_log.size() == 1 && ctl_gate[ch], "ctl_out_drop and gate after sched_ovf");
    wait_stb(ch, 400, r);
    check(r.idx == first_idx_from(d + 64), "restart point after an overflow");
    check(r.restart && r.flush && r.epoch == 2, "restart flags without a commit");
    check(!tuner_tok(r), "restart without a commit would make a token");
    send_item(ch, 0, 1, r.epoch);
    rd(ch_addr(ch, C_ERRS), v);
    check(v == 32'h0001_0000, "ERRS overflow count");

    // a token swallowed by the gate completes with the restart item
    s.rolloff = 12;
    commit_one(ch, s, e, t);
    check(e.epoch == 3, "epoch 3");
    void'(tuner_tok(e));
    pulse_drop(ch, 0);
    idle(30);
    wait_stb(ch, 400, r);
    check(r.restart && r.epoch == 3, "restart after a swallowed token");
    check(!tuner_tok(r), "second token for one epoch");
    idle(5);
    send_item(ch, 0, 1, 3);
    idle(3);
    rd(ch_addr(ch, C_STATUS), v);
    check(v[6] == 0 && v[3:0] == 3, "busy after the restart item of a swallowed token");

    // disable at the commit point
    s.off = 1;
    write_set(ch, s);
    stb_log.delete();
    apb_write(R_COMMIT, 1 << ch, 4'hF, t, v[0]);
    idle(120);
    check(stb_log.size() == 0, "token for MODE.OFF");
    check(ctl_gate[ch], "gate after MODE.OFF");
    rd(ch_addr(ch, C_STATUS), v);
    check(v[7] == 0 && v[6] == 0 && v[3:0] == 4, "STATUS after MODE.OFF");
    rd(ch_addr(ch, C_CMT_LO), v);
    check(v == first_idx_from(t + 64), "CMT_IDX of MODE.OFF");
    expect_rd(R_LANE0_LOAD, 0, "load after MODE.OFF");
    cmt_en[ch] = 0;
    epoch_model[ch]++;
    load_model[0] = 0;

    // MODE.OFF merged into the restart of a drop
    s.off = 0;
    commit_one(ch, s, e, t);
    complete(ch, e);
    out_half[ch] = 0;
    pulse_drop(ch, 0);
    s.off = 1;
    write_set(ch, s);
    stb_log.delete();
    apb_write(R_COMMIT, 1 << ch, 4'hF, t, v[0]);
    epoch_model[ch]++;
    idle(150);
    rd(ch_addr(ch, C_STATUS), v);
    check(v[11] && v[7] && v[6], "STATUS of a MODE.OFF commit waiting in a drop");
    @(posedge clk);
    #0.1;
    out_half[ch] = 1;
    d = cyc;
    idle(120);
    check(stb_log.size() == 0, "token for a merged MODE.OFF");
    check(ctl_gate[ch], "gate after a merged MODE.OFF");
    rd(ch_addr(ch, C_STATUS), v);
    check(v[11] == 0 && v[7] == 0 && v[6] == 0 && v[3:0] == epoch_model[ch],
          $sformatf("STATUS %08h after a merged MODE.OFF", v));
    rd(ch_addr(ch, C_RST_LO), v);
    check(v == first_idx_from(d + 64), $sformatf("RST_IDX %0d of a merged MODE.OFF, expected %0d",
                                                 v, first_idx_from(d + 64)));
    expect_rd(ch_addr(ch, C_RST_HI), 0, "RST_IDX_HI of a merged MODE.OFF");
    rd(ch_addr(ch, C_CMT_LO), v);
    check(v == first_idx_from(d + 64), "CMT_IDX of a merged MODE.OFF");
    expect_rd(R_LANE0_LOAD, 0, "load after a merged MODE.OFF");
    cmt_en[ch] = 0;
    load_model[0] = 0;

    // the next enable ends the drop as a restart
    s.off = 0;
    commit_one(ch, s, e, t);
    check(e.restart && e.flush, "restart flags of the enable after a merged MODE.OFF");
    rd(ch_addr(ch, C_RST_LO), v);
    check(v == e.idx[31:0], "RST_IDX of the enable after a merged MODE.OFF");
    complete(ch, e);

    // lane move
    if (L > 1) begin
      longint k0;
      s = bring_up(0);
      commit_one(0, s, e, t);
      complete(0, e);
      s.lane = 1;
      write_set(0, s);
      stb_log.delete();
      apb_write(R_COMMIT, 1, 4'hF, t, v[0]);
      wait_stb(0, 2000, r);
      k0 = first_idx_from(t + 64);
      check(r.idx == k0 + 256, $sformatf("lane move token at %0d, commit point %0d", r.idx, k0));
      check(r.flush, "lane move flags");
      @(negedge clk);
      check(ctl_lane[0] == 1'b1 && !ctl_gate[0], "lane after the move");
      expect_rd(R_LANE1_LOAD, 512, "LANE1_LOAD after the move");
    end
  endtask
