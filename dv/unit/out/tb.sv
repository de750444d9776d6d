`timescale 1ns / 1ps

module tb;

  localparam integer N = `MCD_NUM_CHANNELS;
  localparam integer L = `MCD_NUM_LANES;
  localparam integer DEPTH = 16;
  localparam integer WATCHDOG = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #1.25 clk = ~clk;
  longint cyc = 0;
  always @(posedge clk) cyc <= cyc + 1;

  logic [L-1:0] demap_vld = 0;
  logic [L*13-1:0] demap_hdr = 0;
  logic [L*18-1:0] demap_llr = 0;
  logic [L-1:0] demap_lock = 0;
  logic [L-1:0] demap_slip = 0;
  logic [N-1:0] ctl_out_drop = 0;
  logic m_axis_tready = 0;
  wire m_axis_tvalid;
  wire [23:0] m_axis_tdata;
  wire [4:0] m_axis_tdest;
  wire [6:0] m_axis_tuser;
  wire [N-1:0] out_drop, out_half;

  mcd_out #(
      .NUM_CHANNELS(N),
      .NUM_LANES(L)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .demap_vld(demap_vld),
      .demap_hdr(demap_hdr),
      .demap_llr(demap_llr),
      .demap_lock(demap_lock),
      .demap_slip(demap_slip),
      .ctl_out_drop(ctl_out_drop),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tdest(m_axis_tdest),
      .m_axis_tuser(m_axis_tuser),
      .out_drop(out_drop),
      .out_half(out_half)
  );

  string test_name;
  int seed;

  task automatic fail(input string why);
    $display("TEST FAILED: %s (cycle %0d)", why, cyc);
    $fatal(1, why);
  endtask

  task automatic check(input bit ok, input string why);
    if (!ok) fail(why);
  endtask

  initial begin
    #(WATCHDOG * 2.5);
    fail("watchdog");
  end

  // expected beat of an item, from the interface output format
  typedef struct {
    logic [23:0] data;
    logic [6:0] user;
    longint id;
  } beat_t;

  function automatic logic [7:0] sx(input logic [5:0] v);
    return {{2{v[5]}}, v};
  endfunction

  // scoreboard: items sent, per channel, in order; each is delivered or dropped
  beat_t sent[N][$];
  longint accepted[N];
  longint delivered[N];
  longint dropped[N];
  bit drop_mode[N];
  bit last_restart_pending[N];
  longint next_id = 0;
  beat_t kept[N][$];
  bit ctl_drop_seen[N];
  longint kept_count[N];

  // items offered in the previous cycle, to match out_drop pulses
  int prev_ch[L];
  bit prev_vld[L];
  bit prev_restart[L];
  longint prev_id[L];

  // traffic control
  int ready_pct = 100;
  int rate_pct = 10;
  bit traffic_on = 0;
  int restart_pct = 0;
  int slip_pct = 10;
  bit lane_swap = 0;
  longint last_item[N];

  // drive items and tready after each edge
  always @(posedge clk) begin
    #0.1;
    m_axis_tready = ($urandom_range(99) < ready_pct);
    demap_vld = 0;
    for (int ln = 0; ln < L; ln++) begin
      int ch;
      ch = $urandom_range(N - 1);
      if (L > 1 && !lane_swap) ch = (ch & ~1) | ln;
      if (ch >= N) ch = ln;
      if (traffic_on && rst_n && cyc - last_item[ch] >= 8 && $urandom_range(99) < rate_pct) begin
        logic [17:0] llr;
        logic lock, restart, slip;
        logic [3:0] epoch;
        beat_t b;
        llr = $urandom;
        lock = $urandom;
        epoch = $urandom;
        restart = ($urandom_range(99) < restart_pct);
        slip = ($urandom_range(99) < slip_pct);
        last_item[ch] = cyc;
        demap_vld[ln] = 1;
        demap_hdr[ln*13+:13] = {5'(ch), epoch, 1'b0, restart, 2'b00};
        demap_llr[ln*18+:18] = llr;
        demap_lock[ln] = lock;
        demap_slip[ln] = slip;
        b.data = {sx(llr[17:12]), sx(llr[11:6]), sx(llr[5:0])};
        b.user = {slip, restart, lock, epoch};
        b.id = next_id++;
        sent[ch].push_back(b);
      end
    end
  end

  // monitor in mid-cycle
  logic prev_tvalid = 0;
  logic prev_tready = 0;
  logic [35:0] prev_beat;
  longint beats = 0;
  longint slip_beats = 0;
  longint restarts = 0;
  int last_dest = -1;
  int rr_errors = 0;
  bit rr_check = 0;
  int half_errors = 0;

  always @(negedge clk) begin
    if (!rst_n) begin
      check(m_axis_tvalid === 1'b0, "tvalid in reset");
      prev_tvalid = 0;
    end else begin
      // stability
      if (prev_tvalid && !prev_tready) begin
        check(m_axis_tvalid === 1'b1, "tvalid dropped before tready");
        check({m_axis_tdata, m_axis_tdest, m_axis_tuser} === prev_beat, "beat changed");
      end
      prev_tvalid = m_axis_tvalid;
      prev_tready = m_axis_tready;
      prev_beat   = {m_axis_tdata, m_axis_tdest, m_axis_tuser};

      // drops reported for the items of the previous cycle
      for (int ch = 0; ch < N; ch++) begin
        if (out_drop[ch]) begin
          beat_t b;
          // the dropped item is the newest one of the channel
          check(sent[ch].size() > 0, "drop without an item");
          b = sent[ch].pop_back();
          dropped[ch]++;
          if (!drop_mode[ch] || b.user[5]) begin
            check(accepted[ch] - delivered[ch] >= DEPTH || ctl_drop_seen[ch], $sformatf(
                  "channel %0d dropped with %0d entries", ch, accepted[ch] - delivered[ch]));
          end
          drop_mode[ch] = 1;
        end
      end
      for (int ln = 0; ln < L; ln++) begin
        if (prev_vld[ln] && !out_drop[prev_ch[ln]]) begin
          int ch;
          ch = prev_ch[ln];
          check(!drop_mode[ch] || prev_restart[ln], $sformatf(
                "channel %0d item kept in drop mode", ch));
          check(accepted[ch] - delivered[ch] < DEPTH + 4, $sformatf(
                "channel %0d item kept beyond the fifo", ch));
          if (prev_restart[ln] && drop_mode[ch]) restarts++;
          if (prev_restart[ln]) drop_mode[ch] = 0;
          accepted[ch]++;
          ctl_drop_seen[ch] = 0;
        end
      end
      for (int ln = 0; ln < L; ln++) begin
        prev_vld[ln] = demap_vld[ln];
        prev_ch[ln] = demap_hdr[ln*13+8+:5];
        prev_restart[ln] = demap_hdr[ln*13+2];
        if (demap_vld[ln] && ctl_out_drop[prev_ch[ln]]) ctl_drop_seen[prev_ch[ln]] = 1;
      end
      for (int ch = 0; ch < N; ch++) begin
        if (ctl_out_drop[ch]) begin
          drop_mode[ch] = 1;
          ctl_drop_seen[ch] = 1;
        end
        if (accepted[ch] - delivered[ch] <= DEPTH / 2 && !out_half[ch]) half_errors++;
      end

      // beats
      if (m_axis_tvalid && m_axis_tready) begin
        int ch;
        beat_t exp;
        ch = m_axis_tdest;
        check(ch < N, "tdest out of range");
        check(delivered[ch] < accepted[ch], $sformatf("channel %0d beat without an item", ch));
        exp = kept[ch].pop_front();
        check(m_axis_tdata === exp.data && m_axis_tuser === exp.user, $sformatf(
              "channel %0d beat %h/%h, expected %h/%h",
              ch,
              m_axis_tdata,
              m_axis_tuser,
              exp.data,
              exp.user
              ));
        delivered[ch]++;
        beats++;
        if (m_axis_tuser[6]) slip_beats++;
        if (rr_check && last_dest >= 0 && ch != (last_dest + 1) % N) rr_errors++;
        last_dest = ch;
      end
    end
  end

  // items that went into a fifo, in order, built from the sent list once the drop is known
  always @(negedge clk) begin
    #0.2;
    for (int ch = 0; ch < N; ch++) begin
      while (sent[ch].size() > 0 && kept_count[ch] < accepted[ch]) begin
        kept[ch].push_back(sent[ch].pop_front());
        kept_count[ch]++;
      end
    end
  end
  task automatic idle(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic reset_all();
    #0.3;
    rst_n = 0;
    idle(3);
    #0.3;
    rst_n = 1;
    for (int ch = 0; ch < N; ch++) begin
      sent[ch].delete();
      kept[ch].delete();
      accepted[ch] = 0;
      delivered[ch] = 0;
      dropped[ch] = 0;
      kept_count[ch] = 0;
      drop_mode[ch] = 0;
      ctl_drop_seen[ch] = 0;
      last_item[ch] = -100;
    end
    for (int ln = 0; ln < L; ln++) prev_vld[ln] = 0;
  endtask

  task automatic drain();
    traffic_on = 0;
    ready_pct  = 100;
    idle(N * 20 + 100);
    for (int ch = 0; ch < N; ch++) begin
      check(delivered[ch] == accepted[ch], $sformatf(
            "channel %0d: %0d accepted, %0d delivered", ch, accepted[ch], delivered[ch]));
      check(sent[ch].size() == 0 && kept[ch].size() == 0, "items neither delivered nor dropped");
    end
    check(half_errors == 0, $sformatf("out_half low with half a fifo or less (%0d)", half_errors));
  endtask

  task automatic test_backpressure();
    longint total_drop;
    ready_pct = 60;
    rate_pct = 8;
    traffic_on = 1;
    restart_pct = 3;
    for (int k = 0; k < 10; k++) begin
      ready_pct = (k % 3 == 2) ? $urandom_range(1, 5) : $urandom_range(30, 100);
      rate_pct  = (k % 3 == 2) ? 25 : 8;
      idle(2000);
    end
    drain();
    total_drop = 0;
    for (int ch = 0; ch < N; ch++) total_drop += dropped[ch];
    check(beats > 1000, "too few beats");
    check(total_drop > 0, "no drop in the backpressure phases");
    $display("beats %0d, drops %0d, restarts %0d", beats, total_drop, restarts);
  endtask

  task automatic test_rr();
    // fill every fifo, then drain with tready high: strict ascending order
    ready_pct  = 0;
    rate_pct   = 100;
    traffic_on = 1;
    idle(200);
    traffic_on = 0;
    idle(5);
    ready_pct = 100;
    // the output queue was filled in arrival order, so start after it
    while (beats < 4) @(posedge clk);
    rr_check = 1;
    idle(N * 4);
    rr_check = 0;
    check(rr_errors == 0, $sformatf("%0d round-robin order errors", rr_errors));
    drain();
  endtask

  task automatic test_drop();
    longint total_drop;
    // backpressure until fifos fill and drop, then restart items end drop mode
    rate_pct   = 100;
    ready_pct  = 0;
    traffic_on = 1;
    idle(1500);
    total_drop = 0;
    for (int ch = 0; ch < N; ch++) begin
      total_drop += dropped[ch];
      check(drop_mode[ch], $sformatf("channel %0d not in drop mode after overflow", ch));
    end
    check(total_drop > 0, "no drop under full backpressure");
    ready_pct   = 50;
    restart_pct = 10;
    idle(3000);
    // an overflow request from the control unit
    restart_pct = 0;
    @(posedge clk);
    #0.2;
    ctl_out_drop[0] = 1;
    @(posedge clk);
    #0.2;
    ctl_out_drop[0] = 0;
    idle(500);
    check(drop_mode[0], "ctl_out_drop ignored");
    restart_pct = 20;
    idle(2000);
    restart_pct = 0;
    drain();
    check(restarts > N, $sformatf("only %0d restarts ended a drop", restarts));
  endtask

  task automatic test_slip();
    // slip flags on every other item, through full and draining fifos
    slip_pct   = 50;
    rate_pct   = 20;
    ready_pct  = 70;
    traffic_on = 1;
    idle(3000);
    ready_pct = 2;
    idle(1000);
    drain();
    check(slip_beats > 100 && beats - slip_beats > 100, $sformatf(
          "slip flags on %0d of %0d beats", slip_beats, beats));
  endtask

  task automatic test_lane_move();
    // every symbol of a channel may come on either lane, so one fifo holds
    // entries written by both lanes
    lane_swap = 1;
    test_backpressure();
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "out_backpressure";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    reset_all();
    case (test_name)
      "out_backpressure": test_backpressure();
      "out_rr": test_rr();
      "out_drop": test_drop();
      "out_slip": test_slip();
      "out_lane_move": test_lane_move();
      default: fail({"unknown test ", test_name});
    endcase
    $display("TEST PASSED");
    $finish;
  end

endmodule
