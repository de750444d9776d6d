  // sync threshold, sync-word overlap and carrier lock

  localparam logic [31:0] SYNC_RESET = 32'h1ACF_FC1D;
  localparam logic [31:0] SYNC_NIBBLES = 32'h0F0F_0F0F;
  localparam logic [31:0] SYNC_LOW = 32'h1234_5678;

  task automatic check_delivered(input int ch);
    check(ctl_sync_t[ch*6+:6] == 6'(cmt_model[ch].sync_t) &&
          ctl_sync_en[ch] == 1'(cmt_model[ch].sync_en) &&
          ctl_sync[ch*32+:32] == cmt_model[ch].sync, $sformatf(
          "channel %0d delivers T %0d, SYNC_EN %0d, SYNC %08h, committed %0d, %0d, %08h", ch,
          ctl_sync_t[ch*6+:6], ctl_sync_en[ch], ctl_sync[ch*32+:32], cmt_model[ch].sync_t,
          cmt_model[ch].sync_en, cmt_model[ch].sync));
  endtask

  // One commit of one channel, its stated reason checked against the model first. The
  // set is written, the delivered fields are checked settle cycles later, and then the
  // COMMIT is written. A commit that sets MODE.OFF completes at its commit point.
  typedef struct {
    int ch;
    set_t s;
    int stated;
    int settle;
    string what;
  } sync_case_t;

  // The cases of a test run from one call site each, because Verilator inlines every
  // task call, and one call per case made the large build's test functions too big.
  task automatic run_cases(input sync_case_t cases[$]);
    set_t sets[N];
    int busy[N];
    int reason[N];
    longint t;
    stb_t e;
    foreach (cases[k]) begin
      int ch;
      set_t s;
      ch = cases[k].ch;
      s = cases[k].s;
      $display("cycle %0d: channel %0d, %s, reason %0d", cyc, ch, cases[k].what, cases[k].stated);
      check(admit(s, cmt_model[ch], cmt_en[ch], load_model) == cases[k].stated, {
            cases[k].what, ": model disagrees with the stated reason"});
      write_set(ch, s);
      idle(cases[k].settle);
      check_delivered(ch);
      if (cases[k].stated == 0 && !s.off) begin
        commit_one(ch, s, e, t);
        check_delivered(ch);
        complete(ch, e);
      end else begin
        for (int i = 0; i < N; i++) busy[i] = 0;
        sets[ch] = s;
        commit_check(1 << ch, sets, busy, t, reason);
        check_delivered(ch);
        if (s.off) idle(90);
      end
    end
  endtask

  function automatic sync_case_t case_of(input int ch, input set_t s, input int stated,
                                         input string what, input int settle = 0);
    sync_case_t c;
    c.ch = ch;
    c.s = s;
    c.stated = stated;
    c.what = what;
    c.settle = settle;
    return c;
  endfunction

  // Register writes, then the COMMIT of one channel, then more writes, all with psel
  // held high. s is the set that the shadow holds at the COMMIT write.
  typedef struct {
    int ch;
    set_t s;
    int stated;
    string what;
    int pre_n;
    logic [11:0] pre_addr[2];
    logic [31:0] pre_data[2];
    int post_n;
    logic [11:0] post_addr;
    logic [31:0] post_data;
  } seq_case_t;

  task automatic run_seq_cases(input seq_case_t cases[$]);
    set_t sets[N];
    int busy[N];
    int reason[N];
    int lds[2];
    logic [N-1:0] req;
    longint ts[$];
    stb_t e;
    for (int i = 0; i < N; i++) busy[i] = 0;
    foreach (cases[k]) begin
      logic [11:0] addr[$];
      logic [31:0] data[$];
      int ch;
      ch = cases[k].ch;
      sets[ch] = cases[k].s;
      $display("cycle %0d: channel %0d, %s, reason %0d", cyc, ch, cases[k].what, cases[k].stated);
      check(admit(cases[k].s, cmt_model[ch], cmt_en[ch], load_model) == cases[k].stated, {
            cases[k].what, ": model disagrees with the stated reason"});
      commit_expect(1 << ch, sets, busy, req, reason, lds);
      for (int i = 0; i < cases[k].pre_n; i++) begin
        addr.push_back(cases[k].pre_addr[i]);
        data.push_back(cases[k].pre_data[i]);
      end
      addr.push_back(R_COMMIT);
      data.push_back(32'(1 << ch));
      if (cases[k].post_n > 0) begin
        addr.push_back(cases[k].post_addr);
        data.push_back(cases[k].post_data);
      end
      stb_log.delete();
      apb_write_seq(addr, data, ts);
      check(ts[cases[k].pre_n] == ts[0] + 2 * cases[k].pre_n, "writes not back to back");
      commit_outcome(ts[cases[k].pre_n], 1 << ch, req, sets, reason, lds);
      check_delivered(ch);
      if (cases[k].stated == 0) begin
        wait_stb(ch, 400, e);
        check_delivered(ch);
        complete(ch, e);
      end
    end
  endtask

  function automatic seq_case_t seq_of(input int ch, input set_t s, input int stated,
                                       input string what);
    seq_case_t c;
    c.ch = ch;
    c.s = s;
    c.stated = stated;
    c.what = what;
    c.pre_n = 0;
    c.post_n = 0;
    return c;
  endfunction

  task automatic test_sync_threshold();
    sync_case_t cases[$];
    set_t s;
    logic [31:0] v;
    int ch;
    int legal_en[8] = '{0, 16, 33, 63, 17, 32, 1, 31};
    int legal_off[5] = '{0, 16, 33, 63, 20};
    model_reset();
    gap_pct = 10;

    // reset: MODE 0x1E001401 and T = 30 delivered with the word disabled
    for (int c = 0; c < N; c++) begin
      expect_rd(ch_addr(c, C_MODE), 32'h1E00_1401, "MODE reset value");
      check(ctl_sync_t[c*6+:6] == 30 && !ctl_sync_en[c] && ctl_sync[c*32+:32] == SYNC_RESET,
            $sformatf("channel %0d committed sync fields after reset", c));
    end
    ch = N - 2;
    wr(ch_addr(ch, C_MODE), 32'hFFFF_FFFF);
    expect_rd(ch_addr(ch, C_MODE), 32'hBF03_3F03, "MODE writable bits");
    wr(ch_addr(ch, C_MODE), 32'h2100_0000, 4'b1000);
    expect_rd(ch_addr(ch, C_MODE), 32'h2103_3F03, "MODE.T written alone");
    check(ctl_sync_t[ch*6+:6] == 30, "shadow MODE write reached ctl_sync_t");

    // a word with overlap 16, so every legal T passes the overlap check
    check(overlap(SYNC_LOW) == 16, "overlap model of the low-overlap word");
    s = bring_up(0);
    s.sync = SYNC_LOW;
    foreach (legal_en[i]) begin
      s.sync_t = legal_en[i];
      s.rolloff = 5 + i;
      cases.push_back(case_of(ch, s, (s.sync_t >= 17 && s.sync_t <= 32) ? 0 : 3, $sformatf(
                              "SYNC_EN, T = %0d", s.sync_t)));
    end

    // without SYNC_EN every T is accepted and delivered as written
    s.sync_en = 0;
    foreach (legal_off[i]) begin
      s.sync_t = legal_off[i];
      cases.push_back(case_of(ch, s, 0, $sformatf("no SYNC_EN, T = %0d", s.sync_t)));
    end

    // the delivered T stays at the committed one through a shadow write and a refusal
    s.sync_en = 1;
    s.sync_t = 12;
    cases.push_back(case_of(ch, s, 3, "T = 12, checked 50 cycles after the shadow write", 50));
    s.sync_t = 25;
    cases.push_back(case_of(ch, s, 0, "T = 25, checked 20 cycles after the shadow write", 20));
    run_cases(cases);
    rd(ch_addr(ch, C_STATUS), v);
    check(status_reason(v) == 0, "accepted commit left a reason");
  endtask

  task automatic test_overlap();
    sync_case_t cases[$];
    set_t s;
    int ch;
    model_reset();
    gap_pct = 10;
    ch = 1;
    check(overlap(SYNC_RESET) == 20 && overlap(SYNC_NIBBLES) == 28,
          "overlap model against the worked values");

    // the reset word overlaps 20, the nibble word 28 and the all-zero word 31
    s = bring_up(0);
    cases.push_back(case_of(ch, s, 0, "reset word at T = 30"));
    s.rolloff = 21;
    s.sync_t = 20;
    cases.push_back(case_of(ch, s, 5, "reset word at T = 20"));
    s.sync_t = 21;
    cases.push_back(case_of(ch, s, 0, "reset word at T = 21"));
    s.sync = SYNC_NIBBLES;
    s.sync_t = 28;
    cases.push_back(case_of(ch, s, 5, "0x0F0F0F0F at T = 28"));
    s.sync_t = 29;
    cases.push_back(case_of(ch, s, 0, "0x0F0F0F0F at T = 29"));
    s.sync = 32'h0000_0000;
    s.sync_t = 17;
    cases.push_back(case_of(ch, s, 5, "all-zero word at T = 17"));
    s.sync_t = 32;
    cases.push_back(case_of(ch, s, 0, "all-zero word at T = 32"));

    // no check without SYNC_EN, and none for MODE.OFF
    s.sync = SYNC_NIBBLES;
    s.sync_t = 20;
    s.sync_en = 0;
    cases.push_back(case_of(ch, s, 0, "0x0F0F0F0F at T = 20 without SYNC_EN"));
    s.sync_en = 1;
    s.off = 1;
    cases.push_back(case_of(ch, s, 0, "MODE.OFF with an overlapping word"));

    // words of every kind with T at and just above their overlap
    s = bring_up(0);
    for (int k = 0; k < 24; k++) begin
      logic [31:0] w, r;
      int ov;
      r = $urandom;
      case (k % 4)
        0: w = r;
        1: w = r & $urandom & $urandom;
        2: w = {4{r[7:0]}} ^ (32'd1 << $urandom_range(31));
        default: w = {2{r[15:0]}} ^ 32'($urandom_range(255));
      endcase
      ov = overlap(w);
      s.sync = w;
      s.sync_t = ov + (k / 4) % 2;
      if (s.sync_t < 17) s.sync_t = 17;
      if (s.sync_t > 32) s.sync_t = 32;
      s.rolloff = 5 + k;
      cases.push_back(case_of(ch, s, (ov >= s.sync_t) ? 5 : 0, $sformatf(
                              "word %08h with overlap %0d at T = %0d", w, ov, s.sync_t)));
    end
    run_cases(cases);
  endtask

  task automatic test_overlap_order();
    sync_case_t cases[$];
    set_t sets[N];
    set_t s;
    int busy[N];
    int reason[N];
    longint t;
    stb_t e;
    model_reset();
    gap_pct = 10;
    for (int i = 0; i < N; i++) busy[i] = 0;

    // range before overlap
    s = bring_up(0);
    s.sync = SYNC_NIBBLES;
    s.sync_t = 28;
    s.r = 65;
    cases.push_back(case_of(0, s, 3, "R = 65 with an overlapping word"));
    s.r = 8;
    s.sync_t = 33;
    cases.push_back(case_of(0, s, 3, "T = 33 with an overlapping word"));
    s.sync_t = 16;
    cases.push_back(case_of(0, s, 3, "T = 16 with an overlapping word"));

    // overlap on the spacing border, which the range check leaves accepted
    s = fast_set(2, 0);
    s.sync = SYNC_NIBBLES;
    s.sync_t = 28;
    cases.push_back(case_of(0, s, 5, "spacing border with an overlapping word"));
    s.sync_t = 29;
    cases.push_back(case_of(0, s, 0, "spacing border"));

    // overlap before load: R = 2 holds 2048 of lane 0, a second one does not fit
    s = fast_set(2, 0);
    s.sync_t = 20;
    cases.push_back(case_of(1, s, 5, "no capacity and an overlapping word"));
    s.sync_t = 30;
    cases.push_back(case_of(1, s, 1, "no capacity"));
    run_cases(cases);

    // busy before overlap
    s = fast_set(2, 0);
    s.rolloff = 33;
    write_set(0, s);
    stb_log.delete();
    for (int k = 0; k < 2; k++) begin
      busy[0] = k;
      sets[0] = s;
      commit_check(1, sets, busy, t, reason);
      check(reason[0] == (k ? 4 : 0), $sformatf("busy case %0d: reason %0d", k, reason[0]));
      s.sync_t = 20;
      write_set(0, s);
    end
    busy[0] = 0;
    wait_stb(0, 400, e);
    complete(0, e);

    // a refusal for overlap leaves the capacity to the next channel of the write
    sets[2] = fast_set(4, 0);
    sets[2].sync_t = 20;
    sets[3] = fast_set(4, 0);
    sets[4] = fast_set(4, 0);
    for (int ch = 2; ch < 5; ch++) write_set(ch, sets[ch]);
    stb_log.delete();
    commit_check(5'b11100, sets, busy, t, reason);
    check(reason[2] == 5 && reason[3] == 0 && reason[4] == 1, $sformatf(
          "race after an overlap refusal: reasons %0d %0d %0d", reason[2], reason[3], reason[4]));
    wait_stb(3, 400, e);
    complete(3, e);
  endtask

  task automatic test_sync_commit();
    sync_case_t first[$];
    seq_case_t cases[$];
    seq_case_t c;
    set_t s;
    int ch;
    model_reset();
    gap_pct = 10;
    ch = 3;
    s = bring_up(0);
    s.sync_t = 28;
    first.push_back(case_of(ch, s, 0, "bring-up at T = 28"));
    run_cases(first);
    s.rolloff = 22;
    wr(ch_addr(ch, C_MODE), mode_val(s.md, s.rolloff, s.lane, s.sync_en, s.sync_t, s.off));

    // a SYNC write right before the COMMIT write is checked
    s.sync = SYNC_NIBBLES;
    c = seq_of(ch, s, 5, "SYNC write then COMMIT, 0x0F0F0F0F at T = 28");
    c.pre_n = 1;
    c.pre_addr[0] = ch_addr(ch, C_SYNC);
    c.pre_data[0] = SYNC_NIBBLES;
    cases.push_back(c);
    s.sync = SYNC_RESET;
    c = seq_of(ch, s, 0, "SYNC write then COMMIT, reset word at T = 28");
    c.pre_n = 1;
    c.pre_addr[0] = ch_addr(ch, C_SYNC);
    c.pre_data[0] = SYNC_RESET;
    cases.push_back(c);

    // so is a MODE write that lowers T
    s.rolloff = 23;
    for (int tv = 20; tv <= 21; tv++) begin
      s.sync_t = tv;
      c = seq_of(ch, s, (tv == 20) ? 5 : 0, $sformatf(
                 "MODE write then COMMIT, reset word at T = %0d", tv));
      c.pre_n = 1;
      c.pre_addr[0] = ch_addr(ch, C_MODE);
      c.pre_data[0] = mode_val(s.md, s.rolloff, s.lane, 1, tv, 0);
      cases.push_back(c);
    end

    // both registers written, the SYNC write last
    s.sync = SYNC_LOW;
    s.sync_t = 17;
    c = seq_of(ch, s, 0, "MODE and SYNC writes then COMMIT, overlap 16 at T = 17");
    c.pre_n = 2;
    c.pre_addr = '{ch_addr(ch, C_MODE), ch_addr(ch, C_SYNC)};
    c.pre_data = '{mode_val(s.md, s.rolloff, s.lane, 1, 17, 0), SYNC_LOW};
    cases.push_back(c);

    // a MODE write right after the COMMIT write reaches only the next commit
    s.sync = SYNC_NIBBLES;
    s.sync_t = 29;
    s.rolloff = 24;
    c = seq_of(ch, s, 0, "COMMIT then MODE write to T = 20");
    c.pre_n = 2;
    c.pre_addr = '{ch_addr(ch, C_MODE), ch_addr(ch, C_SYNC)};
    c.pre_data = '{mode_val(s.md, s.rolloff, s.lane, 1, 29, 0), SYNC_NIBBLES};
    c.post_n = 1;
    c.post_addr = ch_addr(ch, C_MODE);
    c.post_data = mode_val(s.md, s.rolloff, s.lane, 1, 20, 0);
    cases.push_back(c);
    s.sync_t = 20;
    cases.push_back(seq_of(ch, s, 5, "next COMMIT with T = 20 from the later write"));
    run_seq_cases(cases);
    expect_rd(ch_addr(ch, C_MODE), mode_val(s.md, s.rolloff, s.lane, 1, 20, 0),
              "shadow MODE after the commits");
  endtask

  // one demapper item of channel ch on a lane in cycle c, with its lock flags
  task automatic flags_in_cycle(input int ch, input int lane, input int epoch, input bit lock,
                                input bit carlock, input longint c);
    while (cyc < c - 1) begin
      @(posedge clk);
      #0.1;
    end
    check(cyc == c - 1, "item scheduled too late");
    @(posedge clk);
    #0.1;
    demap_vld[lane] = 1;
    demap_hdr[lane*13+:13] = {5'(ch), 4'(epoch), 4'd0};
    demap_lock[lane] = lock;
    demap_carlock[lane] = carlock;
    @(posedge clk);
    #0.1;
    demap_vld[lane] = 0;
    demap_lock[lane] = 0;
    demap_carlock[lane] = 0;
  endtask

  task automatic test_carlock();
    set_t s;
    set_t sets[N];
    int busy[N];
    int reason[N];
    stb_t e;
    longint t, c;
    logic [31:0] v;
    bit lock, carlock;
    int ch;
    model_reset();
    for (int i = 0; i < N; i++) busy[i] = 0;
    gap_pct = 10;
    ch = 2;
    s = bring_up(0);
    commit_one(ch, s, e, t);
    complete(ch, e);
    wr(ch_addr(ch, C_EVENT), 32'h3F);

    // both flags of an item show in the same cycle, c + 1 for an item in cycle c
    lock = 0;
    carlock = 0;
    for (int k = 0; k < 16; k++) begin
      bit new_lock, new_carlock;
      int at;
      new_lock = (k % 4) >= 2;
      new_carlock = k % 2 == 0 || new_lock;
      if (k >= 8) begin
        new_lock = $urandom_range(1);
        new_carlock = $urandom_range(1);
      end
      at = k % 2;
      c = cyc + 10;
      fork
        flags_in_cycle(ch, 0, e.epoch, new_lock, new_carlock, c);
        read_at(ch_addr(ch, C_STATUS), c + at, v);
      join
      if (at == 1) begin
        lock = new_lock;
        carlock = new_carlock;
      end
      check(v[4] == lock && v[13] == carlock, $sformatf(
            "item %0d: STATUS.LOCK %0d and CARLOCK %0d, expected %0d and %0d", k, v[4], v[13],
            lock, carlock));
      lock = new_lock;
      carlock = new_carlock;
      rd(ch_addr(ch, C_STATUS), v);
      check(v[4] == lock && v[13] == carlock, $sformatf("item %0d: flags after the item", k));
      check(v[31:14] == 0, "reserved STATUS bits");
    end

    // a change of CARLOCK alone sets no event
    wr(ch_addr(ch, C_EVENT), 32'h3F);
    send_item(ch, 0, 0, e.epoch, lock, 0, !carlock);
    expect_rd(ch_addr(ch, C_EVENT), 0, "event from a CARLOCK change");
    send_item(ch, 0, 0, e.epoch, !lock, 0, !carlock);
    expect_rd(ch_addr(ch, C_EVENT), 32'h10, "EVENT.LOCK from a LOCK change");
    wr(ch_addr(ch, C_EVENT), 32'h3F);
    send_item(ch, 0, 0, e.epoch, 1, 0, 1);

    // another channel's items leave it alone
    send_item(ch + 1, 0, 0, 0, 0, 0, 0);
    rd(ch_addr(ch, C_STATUS), v);
    check(v[4] && v[13], "flags changed by another channel");
    rd(ch_addr(ch + 1, C_STATUS), v);
    check(!v[4] && !v[13], "flags of a disabled channel");

    // two lanes report the channel in one cycle, the higher lane is taken
    if (L > 1) begin
      c = cyc + 10;
      fork
        flags_in_cycle(ch, 0, e.epoch, 1, 1, c);
        flags_in_cycle(ch, 1, e.epoch, 0, 0, c);
      join
      rd(ch_addr(ch, C_STATUS), v);
      check(!v[4] && !v[13], "flags not from the higher lane");
      send_item(ch, 0, 0, e.epoch, 1, 0, 1);
    end

    // disabling the channel clears both flags, and its items are ignored
    s.off = 1;
    write_set(ch, s);
    sets[ch] = s;
    commit_check(1 << ch, sets, busy, t, reason);
    check(reason[ch] == 0, "MODE.OFF refused");
    idle(90);
    rd(ch_addr(ch, C_STATUS), v);
    check(!v[7] && !v[4] && !v[13], $sformatf("STATUS %08h after MODE.OFF", v));
    send_item(ch, 0, 0, e.epoch + 1, 1, 0, 1);
    rd(ch_addr(ch, C_STATUS), v);
    check(!v[4] && !v[13], "flags from an item of a disabled channel");
  endtask
