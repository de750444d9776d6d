  // busy per kind of commit, and commits that race for the last lane capacity

  // drive one demapper item in cycle c
  task automatic item_in_cycle(input int ch, input bit tok, input bit restart, input int epoch,
                               input longint c);
    while (cyc < c - 1) begin
      @(posedge clk);
      #0.1;
    end
    check(cyc == c - 1, "item scheduled too late");
    @(posedge clk);
    #0.1;
    demap_vld[0] = 1;
    demap_hdr[12:0] = {5'(ch), 4'(epoch), 1'b0, restart, 1'b0, tok};
    @(posedge clk);
    #0.1;
    demap_vld[0] = 0;
  endtask

  // commit channels already written, in one write, with the model outcome
  task automatic commit_mask(input logic [N-1:0] mask, input set_t sets[N], output int reason[N],
                             output longint t);
    int busy[N];
    for (int i = 0; i < N; i++) busy[i] = 0;
    commit_check(mask, sets, busy, t, reason);
  endtask

  // base load on lane 0: channel 0 at R = 2 and channel 1 at R = 8, 2560 in all
  task automatic base_load(ref set_t sets[N]);
    int reason[N];
    longint t;
    stb_t e;
    sets[0] = fast_set(2, 0);
    sets[1] = fast_set(8, 0);
    write_set(0, sets[0]);
    write_set(1, sets[1]);
    stb_log.delete();
    commit_mask(2'b11, sets, reason, t);
    check(reason[0] == 0 && reason[1] == 0, "base load refused");
    wait_stb(0, 400, e);
    complete(0, e);
    wait_stb(1, 400, e);
    complete(1, e);
    expect_rd(R_LANE0_LOAD, 2560, "base load");
  endtask

  task automatic test_race();
    set_t sets[N];
    int reason[N];
    longint t;
    logic [11:0] addr[$];
    logic [31:0] data[$];
    longint ts[$];
    logic [N-1:0] masks[3];
    logic [31:0] v;
    stb_t e;
    int lds[2];
    model_reset();
    gap_pct = 10;
    base_load(sets);
    wr(R_IRQ_ENABLE, 32'hFFFF_FFFF);

    // one write: channels 2 and 3 at R = 4 race for the 1126 left, the lower wins
    sets[2] = fast_set(4, 0);
    sets[3] = fast_set(4, 0);
    write_set(2, sets[2]);
    write_set(3, sets[3]);
    stb_log.delete();
    commit_mask(4'b1100, sets, reason, t);
    check(reason[2] == 0 && reason[3] == 1, "race in one write not won by the lower channel");
    rd(ch_addr(3, C_STATUS), v);
    check(v[6] == 0 && status_reason(v) == 1, "loser STATUS");
    rd(ch_addr(2, C_STATUS), v);
    check(v[6] == 1 && status_reason(v) == 0, "winner STATUS");
    check(irq === 1'b0, "irq after the refusal event was cleared");
    wait_stb(2, 400, e);
    complete(2, e);

    // free channel 2, then consecutive writes: channel 5 first, channel 4 second
    sets[2].off = 1;
    write_set(2, sets[2]);
    commit_mask(4'b0100, sets, reason, t);
    idle(80);
    expect_rd(R_LANE0_LOAD, 2560, "load after MODE.OFF");
    sets[4] = fast_set(4, 0);
    sets[5] = fast_set(4, 0);
    write_set(4, sets[4]);
    write_set(5, sets[5]);
    addr = '{R_COMMIT, R_COMMIT};
    data = '{32'h20, 32'h10};
    stb_log.delete();
    apb_write_seq(addr, data, ts);
    adm_schedule(ts[0], 'h20);
    adm_schedule(ts[1], 'h10);
    read_at(ch_addr(4, C_STATUS), req_start[4] + 5, v);
    check(v[6] == 0 && status_reason(v) == 1, $sformatf(
          "later write not refused for load, STATUS %08h", v));
    rd(R_IRQ_STATUS, v);
    check(v[4] && !v[5], "IRQ_STATUS after the race of two writes");
    check(irq === 1'b1, "irq low with a refusal enabled");
    rd(ch_addr(4, C_EVENT), v);
    check(v[0] == 1, "EVENT.REFUSED of the later write");
    wr(ch_addr(4, C_EVENT), 32'h1);
    rd(ch_addr(5, C_STATUS), v);
    check(v[6] == 1 && status_reason(v) == 0, "earlier write refused");
    rd(R_IRQ_STATUS, v);
    check(!v[4], "IRQ_STATUS after the refusal was cleared");
    cmt_model[5] = sets[5];
    cmt_en[5] = 1;
    epoch_model[5]++;
    load_model[0] = 2560 + 1024;
    expect_rd(R_LANE0_LOAD, load_model[0], "load after the race of two writes");
    wait_stb(5, 400, e);
    complete(5, e);

    // two writes that arrive while an earlier four-channel write is evaluated keep
    // their order: channel 7 is written before channel 6 and takes the capacity
    do_reset();
    model_reset();
    base_load(sets);
    for (int ch = 2; ch < 6; ch++) begin
      sets[ch] = fast_set(64, 0);
      sets[ch].hb = 2;
      sets[ch].sps = 4 * 65536;
      write_set(ch, sets[ch]);
    end
    sets[6] = fast_set(8, 0);
    sets[7] = fast_set(8, 0);
    write_set(6, sets[6]);
    write_set(7, sets[7]);
    masks[0] = 'h3C;
    masks[1] = 'h80;
    masks[2] = 'h40;
    lds = load_model;
    for (int w = 0; w < 3; w++) begin
      for (int ch = 0; ch < 8; ch++) begin
        if (masks[w][ch]) begin
          reason[ch] = admit(sets[ch], cmt_model[ch], cmt_en[ch], lds);
          if (reason[ch] == 0) apply_load(sets[ch], cmt_model[ch], cmt_en[ch], lds);
        end
      end
    end
    check(reason[7] == 0 && reason[6] == 1, "model order of the queued writes");
    addr = '{R_COMMIT, R_COMMIT, R_COMMIT};
    data = '{32'(masks[0]), 32'(masks[1]), 32'(masks[2])};
    stb_log.delete();
    apb_write_seq(addr, data, ts);
    for (int w = 0; w < 3; w++) adm_schedule(ts[w], masks[w]);
    check(req_start[7] > ts[2], "second write not queued behind the first");
    read_at(ch_addr(6, C_STATUS), req_start[6] + 5, v);
    check(v[6] == 0 && status_reason(v) == 1, $sformatf("channel 6 STATUS %08h", v));
    rd(ch_addr(7, C_STATUS), v);
    check(v[6] == 1 && status_reason(v) == 0, $sformatf("channel 7 STATUS %08h", v));
    expect_rd(R_LANE0_LOAD, lds[0], "LANE0_LOAD after the queued writes");
    for (int ch = 2; ch < 8; ch++) begin
      if (ch != 6) begin
        wait_stb(ch, 400, e);
        check(e.idx == first_idx_from(cp_cycle(ch)), $sformatf(
              "channel %0d commit point %0d", ch, e.idx));
      end
    end
  endtask

  task automatic test_busy();
    set_t sets[N];
    set_t s;
    int reason[N];
    longint t, c;
    logic err;
    logic [31:0] v;
    stb_t e, r;
    model_reset();
    gap_pct = 0;

    // refused: busy from t + 1 until the outcome in s + 5 = t + 6
    for (int k = 0; k < 3; k++) begin
      s = bring_up(0);
      s.r = 1;
      write_set(0, s);
      apb_write(R_COMMIT, 1, 4'hF, t, err);
      adm_schedule(t, 1);
      check(req_start[0] == t + 1, "admission not idle");
      // reads in t + 3 and s + 4 = t + 5 see the request, s + 5 its outcome
      read_at(ch_addr(0, C_STATUS), t + 3 + 2 * k - (k / 2), v);
      check(v[6] == (k < 2), $sformatf("refused commit busy %0d in read %0d", v[6], k));
      check(status_reason(v) == ((k < 2) ? 0 : 3), $sformatf(
            "refused commit reason %0d in read %0d", status_reason(v), k));
      idle(10);
      wr(ch_addr(0, C_EVENT), 32'h3F);
      s.r = 8;
      write_set(0, s);
      s.off = 1;
      write_set(0, s);
      commit_mask(1, '{default: s}, reason, t);
      idle(80);
    end
    wr(ch_addr(0, C_EVENT), 32'h3F);

    // flushing: busy until the token item leaves the demapper, and a commit
    // written meanwhile is refused as busy without touching the one in flight
    for (int k = 0; k < 2; k++) begin
      s = bring_up(0);
      s.r = 10 + k;
      commit_one(1, s, e, t);
      if (k == 0) begin
        apb_write(R_COMMIT, 2, 4'hF, t, err);
        read_at(ch_addr(1, C_STATUS), t + 3, v);
        check(v[6] == 1 && status_reason(v) == 4, "busy refusal not shown in t + 3");
        rd(ch_addr(1, C_EVENT), v);
        check(v[0] == 1, "EVENT.REFUSED of a busy refusal");
        wr(ch_addr(1, C_EVENT), 32'h3F);
      end
      void'(tuner_tok(e));
      c = cyc + 10;
      fork
        item_in_cycle(1, 1, 0, e.epoch, c);
        read_at(ch_addr(1, C_STATUS), c + k, v);
      join
      check(v[6] == (k == 0) && (v[3:0] == e.epoch) == (k != 0), $sformatf(
            "flushing commit STATUS %08h in cycle %0d of the token item", v, k));
      wr(ch_addr(1, C_EVENT), 32'h3F);
    end

    // MODE.OFF: busy until the commit point, read from a + 4
    for (int k = 0; k < 2; k++) begin
      s = bring_up(0);
      s.off = 1;
      write_set(2, s);
      apb_write(R_COMMIT, 4, 4'hF, t, err);
      adm_schedule(t, 4);
      read_at(ch_addr(2, C_STATUS), cp_cycle(2) + 3 + k, v);
      check(first_idx_from(cp_cycle(2)) >= 0 && acc_cycle[first_idx_from(cp_cycle(2))] == cp_cycle(2),
            "sample gap at the commit point");
      check(v[6] == (k == 0), $sformatf("MODE.OFF busy %0d in a + %0d", v[6], 3 + k));
      wr(ch_addr(2, C_EVENT), 32'h3F);
      cmt_model[2] = s;
      epoch_model[2] = (epoch_model[2] + 1) % 16;
    end

    // merged into an overflow restart: busy until the restart item
    s = bring_up(0);
    commit_one(3, s, e, t);
    complete(3, e);
    s.r = 12;
    write_set(3, s);
    stb_log.delete();
    check(admit(s, cmt_model[3], cmt_en[3], load_model) == 0, "merged commit model");
    apb_write(R_COMMIT, 8, 4'hF, t, err);
    adm_schedule(t, 8);

    // accepted commit in the model
    apply_load(s, cmt_model[3], cmt_en[3], load_model);
    cmt_model[3] = s;
    epoch_model[3] = (epoch_model[3] + 1) % 16;
    @(posedge clk);
    #0.1;
    sched_ovf[3] = 1;
    @(posedge clk);
    #0.1;
    sched_ovf[3] = 0;
    wait_stb(3, 400, r);
    check(r.restart && r.flush && r.epoch == e.epoch + 1, "merged restart flags");
    void'(tuner_tok(r));
    rd(ch_addr(3, C_STATUS), v);
    check(v[6] == 1, "merged commit not busy before its restart item");
    c = cyc + 10;
    fork
      item_in_cycle(3, 1, 1, r.epoch, c);
      read_at(ch_addr(3, C_STATUS), c + 1, v);
    join
    check(v[6] == 0 && v[3:0] == r.epoch, $sformatf("merged commit STATUS %08h", v));
    expect_rd(R_LANE0_LOAD, load_model[0], "load after the merged commit");
    wr(ch_addr(3, C_EVENT), 32'h3F);

    // lane move: busy until the token after the 256 gated samples leaves
    if (L > 1) begin
      s = bring_up(0);
      commit_one(4, s, e, t);
      complete(4, e);
      s.lane = 1;
      write_set(4, s);
      stb_log.delete();
      apb_write(R_COMMIT, 16, 4'hF, t, err);
      adm_schedule(t, 16);
      wait_stb(4, 2000, r);
      check(r.idx == first_idx_from(cp_cycle(4)) + 256, "lane move token");
      void'(tuner_tok(r));
      rd(ch_addr(4, C_STATUS), v);
      check(v[6] == 1, "lane move not busy before its token item");
      c = cyc + 10;
      fork
        item_in_cycle(4, 1, 0, r.epoch, c);
        read_at(ch_addr(4, C_STATUS), c + 1, v);
      join
      check(v[6] == 0 && v[3:0] == r.epoch && v[12] == 1, $sformatf("lane move STATUS %08h", v));
    end
  endtask

  // every channel in one write: the last bits start after t + 52 and their commit
  // points follow their classification
  task automatic test_commit_wide();
    set_t sets[N];
    int reason[N];
    longint t;
    stb_t e;
    model_reset();
    gap_pct = 15;
    for (int ch = 0; ch < N; ch++) begin
      sets[ch] = fast_set(64, 0);
      sets[ch].freq = 32'h0100_0000 * ch;
      write_set(ch, sets[ch]);
    end
    stb_log.delete();
    commit_mask({N{1'b1}}, sets, reason, t);
    for (int ch = 0; ch < N; ch++) begin
      check(reason[ch] == 0, $sformatf("channel %0d refused", ch));
      check(req_start[ch] == t + 1 + 2 * ch, $sformatf("channel %0d start", ch));
    end
    for (int ch = 0; ch < N; ch++) begin
      wait_stb(ch, 600, e);
      check(e.idx == first_idx_from(cp_cycle(ch)), $sformatf(
            "channel %0d commit point %0d, expected %0d (start t + %0d)", ch, e.idx,
            first_idx_from(cp_cycle(ch)), req_start[ch] - t));
      check(e.epoch == 1 && e.flush, $sformatf("channel %0d token", ch));
    end
    if (N > 26) check(cp_cycle(N - 1) > t + 64, "no commit point after t + 64");
    for (int ch = 0; ch < N; ch++) check(ctl_freq[ch*32+:32] == sets[ch].freq, "committed FREQ");
  endtask
