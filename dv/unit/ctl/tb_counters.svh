  // saturating counters

  localparam int COUNT_MAX = 16'hFFFF;
  localparam int COUNT_PAST = 1000;

  logic [N-1:0] neighbour_mask = 0;

  // neighbours of the counting channel keep their gate low
  always @(negedge clk) begin
    if (rst_n && (ctl_gate & neighbour_mask) != 0)
      fail($sformatf("gate of a neighbour raised, ctl_gate %0h", ctl_gate & neighbour_mask));
  end

  localparam bit [2:0] SRC_SLIP = 3'b001;
  localparam bit [2:0] SRC_OVF = 3'b010;
  localparam bit [2:0] SRC_DROP = 3'b100;

  task automatic count_sources(input bit [2:0] src, input int ch);
    demap_vld[0] = src[0];
    demap_slip[0] = src[0];
    if (src[0]) demap_hdr[12:0] = {5'(ch), 4'(epoch_model[ch]), 4'b0000};
    sched_ovf[ch] = src[1];
    out_drop[ch]  = src[2];
  endtask

  // sources of channel ch held high for n cycles, an item or a pulse per cycle each
  task automatic count_hold(input bit [2:0] src, input int ch, input int n);
    if (n == 0) return;
    @(posedge clk);
    #0.1;
    count_sources(src, ch);
    #(2.5 * n);
    count_sources(3'b000, ch);
  endtask

  // a clearing write whose access phase meets one count of a source
  task automatic clear_meets(input logic [11:0] addr, input bit [2:0] src, input int ch);
    @(posedge clk);
    #0.1;
    psel = 1; penable = 0; pwrite = 1; paddr = addr; pwdata = $urandom; pstrb = 4'h0;
    @(posedge clk);
    #0.1;
    penable = 1;
    count_sources(src, ch);
    @(posedge clk);
    #0.1;
    psel = 0; penable = 0; pwrite = 0;
    count_sources(3'b000, ch);
  endtask

  // exact DROPS and ERRS of a channel, from the counts of its three sources
  task automatic expect_counts(input int ch, input int count[3], input string what);
    logic [31:0] errs;
    errs = {16'(count[1] > COUNT_MAX ? COUNT_MAX : count[1]),
            16'(count[0] > COUNT_MAX ? COUNT_MAX : count[0])};
    idle(2);
    expect_rd(ch_addr(ch, C_ERRS), errs, {"ERRS ", what});
    expect_rd(ch_addr(ch, C_DROPS), count[2] > COUNT_MAX ? COUNT_MAX : count[2], {"DROPS ", what});
  endtask

  // sources held together, then the counts read back
  task automatic count_step(input bit [2:0] src, input int ch, input int n, ref int count[3],
                            input string what);
    count_hold(src, ch, n);
    for (int k = 0; k < 3; k++) if (src[k]) count[k] += n;
    expect_counts(ch, count, what);
  endtask

  // one source at a time through its maximum and past it
  task automatic count_through(input int k, input int ch, ref int count[3], input string what);
    while (count[k] < COUNT_MAX + 1) count_step(3'b001 << k, ch, 1, count, what);
    count_step(3'b001 << k, ch, COUNT_PAST, count, what);
  endtask

  task automatic test_counters();
    stb_t e;
    longint t;
    logic [31:0] v;
    int ch, low, high;
    int count[3];
    model_reset();
    gap_pct = 10;
    ch = 1 + $urandom_range(N - 3);
    low = ch - 1;
    high = ch + 1;
    for (int n = low; n <= high; n++) begin
      commit_one(n, bring_up(0), e, t);
      complete(n, e);
    end
    for (int n = 0; n < N; n++) wr(ch_addr(n, C_EVENT), 32'h3F);
    stb_log.delete();
    ovf_pulse_log.delete();
    neighbour_mask = (1 << low) | (1 << high);
    count = '{0, 0, 0};

    // all three counts staggered by 1000, with a slip of each neighbour in between
    count_step(SRC_SLIP, ch, 1000, count, "first slips");
    count_step(SRC_SLIP | SRC_OVF, ch, 1000, count, "first overflows");
    count_step(SRC_SLIP | SRC_OVF | SRC_DROP, ch, 28000, count, "counting together");
    count_hold(SRC_SLIP, low, 1);
    count_step(SRC_SLIP | SRC_OVF | SRC_DROP, ch, 30000, count, "counting together");
    count_hold(SRC_SLIP, high, 1);
    count_step(SRC_SLIP | SRC_OVF | SRC_DROP, ch, COUNT_MAX - 2 - count[0], count,
               "two below saturation");
    count_through(0, ch, count, "through slip saturation");
    count_step(SRC_OVF | SRC_DROP, ch, COUNT_MAX - 2 - count[1], count, "two below saturation");
    count_through(1, ch, count, "through overflow saturation");
    count_step(SRC_DROP, ch, COUNT_MAX - 2 - count[2], count, "two below saturation");
    count_through(2, ch, count, "through drop saturation");

    // a write to the saturated ERRS, and one to the saturated DROPS meeting a drop
    wr(ch_addr(ch, C_ERRS), $urandom, 4'h0);
    expect_rd(ch_addr(ch, C_ERRS), 0, "saturated ERRS after a write");
    clear_meets(ch_addr(ch, C_DROPS), SRC_DROP, ch);
    idle(2);
    expect_rd(ch_addr(ch, C_DROPS), 0, "saturated DROPS after a write meeting a drop");
    count = '{0, 0, 0};
    count_step(SRC_DROP, ch, 1, count, "counting again after the clear");

    // both ERRS counts met by a clear below saturation
    count_step(SRC_SLIP, ch, 3, count, "after the clears");
    count_step(SRC_OVF, ch, 5, count, "after the clears");
    clear_meets(ch_addr(ch, C_ERRS), SRC_SLIP, ch);
    idle(2);
    expect_rd(ch_addr(ch, C_ERRS), 0, "ERRS after a write meeting a slip");
    count_hold(SRC_OVF, ch, 2);
    clear_meets(ch_addr(ch, C_ERRS), SRC_OVF, ch);
    idle(2);
    expect_rd(ch_addr(ch, C_ERRS), 0, "ERRS after a write meeting an overflow");

    // the neighbours saw their own slip and nothing else
    idle(300);
    neighbour_mask = 0;
    foreach (stb_log[i])
      check(stb_log[i].ch == ch, $sformatf("token strobe of neighbour %0d", stb_log[i].ch));
    foreach (ovf_pulse_log[i])
      check(ovf_pulse_log[i] == ch, $sformatf("ctl_out_drop of neighbour %0d", ovf_pulse_log[i]));
    for (int n = low; n <= high; n += 2) begin
      expect_rd(ch_addr(n, C_ERRS), 32'h0000_0001, "ERRS of a neighbour");
      expect_rd(ch_addr(n, C_DROPS), 0, "DROPS of a neighbour");
      expect_rd(ch_addr(n, C_EVENT), 32'h20, "EVENT of a neighbour");
      rd(ch_addr(n, C_STATUS), v);
      check(v[3:0] == epoch_model[n] && v[7] && !v[6] && !v[11],
            $sformatf("STATUS %08h of neighbour %0d", v, n));
    end
    rd(ch_addr(ch, C_EVENT), v);
    check(v[5:2] == 4'b1011, $sformatf("EVENT %08h of the counting channel", v));
    expect_rd(R_OVR_COUNT, 0, "OVR_COUNT beside the channel counters");
  endtask
