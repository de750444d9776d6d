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

  // one commit of one channel, the stated reason checked against the model first. A
  // commit that sets MODE.OFF places no token and completes at its commit point.
  task automatic commit_expecting(input int ch, input set_t s, input int stated, input string what);
    set_t sets[N];
    int busy[N];
    int reason[N];
    longint t;
    stb_t e;
    $display("cycle %0d: channel %0d, %s, reason %0d", cyc, ch, what, stated);
    check(admit(s, cmt_model[ch], cmt_en[ch], load_model) == stated, {
          what, ": model disagrees with the stated reason"});
    if (stated == 0 && !s.off) begin
      commit_one(ch, s, e, t);
      check_delivered(ch);
      complete(ch, e);
    end else begin
      for (int i = 0; i < N; i++) busy[i] = 0;
      sets[ch] = s;
      write_set(ch, s);
      commit_check(1 << ch, sets, busy, t, reason);
      check_delivered(ch);
      if (s.off) idle(90);
    end
  endtask

  // register writes, then COMMIT of one channel, then more writes, with psel held high
  task automatic commit_seq(input logic [11:0] pre_addr[$], input logic [31:0] pre_data[$],
                            input logic [11:0] post_addr[$], input logic [31:0] post_data[$],
                            input int ch, input set_t s, input int stated, input string what);
    set_t sets[N];
    int busy[N];
    int reason[N];
    int lds[2];
    logic [N-1:0] req;
    logic [11:0] addr[$];
    logic [31:0] data[$];
    longint ts[$];
    stb_t e;
    for (int i = 0; i < N; i++) busy[i] = 0;
    sets[ch] = s;
    $display("cycle %0d: channel %0d, %s, reason %0d", cyc, ch, what, stated);
    check(admit(s, cmt_model[ch], cmt_en[ch], load_model) == stated, {
          what, ": model disagrees with the stated reason"});
    commit_expect(1 << ch, sets, busy, req, reason, lds);
    addr = pre_addr;
    data = pre_data;
    addr.push_back(R_COMMIT);
    data.push_back(32'(1 << ch));
    foreach (post_addr[i]) begin
      addr.push_back(post_addr[i]);
      data.push_back(post_data[i]);
    end
    stb_log.delete();
    apb_write_seq(addr, data, ts);
    check(ts[pre_addr.size()] == ts[0] + 2 * pre_addr.size(), "writes not back to back");
    commit_outcome(ts[pre_addr.size()], 1 << ch, req, sets, reason, lds);
    check_delivered(ch);
    if (stated == 0) begin
      wait_stb(ch, 400, e);
      check_delivered(ch);
      complete(ch, e);
    end
  endtask

  task automatic test_sync_threshold();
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
      int tv;
      tv = legal_en[i];
      s.sync_t = tv;
      s.rolloff = 5 + i;
      commit_expecting(ch, s, (tv >= 17 && tv <= 32) ? 0 : 3, $sformatf("SYNC_EN, T = %0d", tv));
    end

    // without SYNC_EN every T is accepted and delivered as written
    s.sync_en = 0;
    foreach (legal_off[i]) begin
      int tv;
      tv = legal_off[i];
      s.sync_t = tv;
      commit_expecting(ch, s, 0, $sformatf("no SYNC_EN, T = %0d", tv));
    end

    // the delivered T stays at the committed one through shadow writes and a refusal
    wr(ch_addr(ch, C_MODE), mode_val(s.md, s.rolloff, s.lane, 1, 12, 0));
    idle(50);
    check_delivered(ch);
    s.sync_en = 1;
    s.sync_t = 12;
    commit_expecting(ch, s, 3, "T = 12 after a shadow write");
    s.sync_t = 25;
    wr(ch_addr(ch, C_MODE), mode_val(s.md, s.rolloff, s.lane, 1, 25, 0));
    idle(20);
    check_delivered(ch);
    commit_expecting(ch, s, 0, "T = 25");
    rd(ch_addr(ch, C_STATUS), v);
    check(status_reason(v) == 0, "accepted commit left a reason");
  endtask

  task automatic test_overlap();
    set_t s;
    int ch;
    model_reset();
    gap_pct = 10;
    ch = 1;
    check(overlap(SYNC_RESET) == 20 && overlap(SYNC_NIBBLES) == 28,
          "overlap model against the worked values");

    // the reset word overlaps 20, the nibble word 28
    s = bring_up(0);
    commit_expecting(ch, s, 0, "reset word at T = 30");
    s.sync_t = 20;
    s.rolloff = 21;
    commit_expecting(ch, s, 5, "reset word at T = 20");
    s.sync_t = 21;
    commit_expecting(ch, s, 0, "reset word at T = 21");
    s.sync = SYNC_NIBBLES;
    s.sync_t = 28;
    commit_expecting(ch, s, 5, "0x0F0F0F0F at T = 28");
    s.sync_t = 29;
    commit_expecting(ch, s, 0, "0x0F0F0F0F at T = 29");
    s.sync_t = 17;
    s.sync = 32'h0000_0000;
    commit_expecting(ch, s, 5, "all-zero word at T = 17");
    s.sync_t = 32;
    commit_expecting(ch, s, 0, "all-zero word at T = 32");

    // no check without SYNC_EN, and none for MODE.OFF
    s.sync = SYNC_NIBBLES;
    s.sync_t = 20;
    s.sync_en = 0;
    commit_expecting(ch, s, 0, "0x0F0F0F0F at T = 20 without SYNC_EN");
    s.sync_en = 1;
    s.off = 1;
    commit_expecting(ch, s, 0, "MODE.OFF with an overlapping word");

    // words of every kind with T at and just above their overlap
    s = bring_up(0);
    for (int k = 0; k < 24; k++) begin
      logic [31:0] w, r;
      int ov, exp;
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
      exp = (ov >= s.sync_t) ? 5 : 0;
      commit_expecting(ch, s, exp, $sformatf("word %08h with overlap %0d at T = %0d", w, ov,
                                             s.sync_t));
    end
  endtask

  task automatic test_overlap_order();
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
    commit_expecting(0, s, 3, "R = 65 with an overlapping word");
    s.r = 8;
    s.sync_t = 33;
    commit_expecting(0, s, 3, "T = 33 with an overlapping word");
    s.sync_t = 16;
    commit_expecting(0, s, 3, "T = 16 with an overlapping word");

    // overlap on the spacing border, which the range check leaves accepted
    s = fast_set(2, 0);
    s.sync = SYNC_NIBBLES;
    s.sync_t = 28;
    commit_expecting(0, s, 5, "spacing border with an overlapping word");
    s.sync_t = 29;
    commit_expecting(0, s, 0, "spacing border");

    // overlap before load: R = 2 holds 2048 of lane 0, a second one does not fit
    s = fast_set(2, 0);
    s.sync_t = 20;
    commit_expecting(1, s, 5, "no capacity and an overlapping word");
    s.sync_t = 30;
    commit_expecting(1, s, 1, "no capacity");

    // busy before overlap
    s = fast_set(2, 0);
    s.rolloff = 33;
    write_set(0, s);
    stb_log.delete();
    sets[0] = s;
    commit_check(1, sets, busy, t, reason);
    check(reason[0] == 0, "commit in flight refused");
    s.sync_t = 20;
    write_set(0, s);
    busy[0] = 1;
    sets[0] = s;
    commit_check(1, sets, busy, t, reason);
    check(reason[0] == 4, "busy channel with an overlapping word not refused as busy");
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
    set_t s;
    int ch;
    logic [11:0] none_addr[$];
    logic [31:0] none_data[$];
    model_reset();
    gap_pct = 10;
    ch = 3;
    s = bring_up(0);
    s.sync_t = 28;
    commit_expecting(ch, s, 0, "bring-up at T = 28");

    // a SYNC write right before the COMMIT write is checked
    s.rolloff = 22;
    wr(ch_addr(ch, C_MODE), mode_val(s.md, s.rolloff, s.lane, s.sync_en, s.sync_t, s.off));
    s.sync = SYNC_NIBBLES;
    commit_seq('{ch_addr(ch, C_SYNC)}, '{SYNC_NIBBLES}, none_addr, none_data, ch, s, 5,
               "SYNC write then COMMIT, 0x0F0F0F0F at T = 28");
    s.sync = SYNC_RESET;
    commit_seq('{ch_addr(ch, C_SYNC)}, '{SYNC_RESET}, none_addr, none_data, ch, s, 0,
               "SYNC write then COMMIT, reset word at T = 28");

    // so is a MODE write that lowers T
    s.sync_t = 20;
    s.rolloff = 23;
    commit_seq('{ch_addr(ch, C_MODE)}, '{mode_val(s.md, s.rolloff, s.lane, 1, 20, 0)}, none_addr,
               none_data, ch, s, 5, "MODE write then COMMIT, reset word at T = 20");
    s.sync_t = 21;
    commit_seq('{ch_addr(ch, C_MODE)}, '{mode_val(s.md, s.rolloff, s.lane, 1, 21, 0)}, none_addr,
               none_data, ch, s, 0, "MODE write then COMMIT, reset word at T = 21");

    // both registers written, the SYNC write last
    s.sync = SYNC_LOW;
    s.sync_t = 17;
    commit_seq('{ch_addr(ch, C_MODE), ch_addr(ch, C_SYNC)}, '{
               mode_val(s.md, s.rolloff, s.lane, 1, 17, 0), SYNC_LOW}, none_addr, none_data, ch,
               s, 0, "MODE and SYNC writes then COMMIT, overlap 16 at T = 17");

    // a MODE write right after the COMMIT write reaches only the next commit
    s.sync = SYNC_NIBBLES;
    s.sync_t = 29;
    s.rolloff = 24;
    commit_seq('{ch_addr(ch, C_MODE), ch_addr(ch, C_SYNC)}, '{
               mode_val(s.md, s.rolloff, s.lane, 1, 29, 0), SYNC_NIBBLES}, '{
               ch_addr(ch, C_MODE)}, '{mode_val(s.md, s.rolloff, s.lane, 1, 20, 0)}, ch, s, 0,
               "COMMIT then MODE write to T = 20");
    expect_rd(ch_addr(ch, C_MODE), mode_val(s.md, s.rolloff, s.lane, 1, 20, 0),
              "shadow MODE after the commit");
    s.sync_t = 20;
    commit_seq(none_addr, none_data, none_addr, none_data, ch, s, 5,
               "next COMMIT with T = 20 from the later write");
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
