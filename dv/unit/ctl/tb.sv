`timescale 1ns / 1ps

module tb;

  localparam integer N = `MCD_NUM_CHANNELS;
  localparam integer L = `MCD_NUM_LANES;
  localparam integer WATCHDOG = 400000;

  // register map, from the interface specification
  localparam [11:0] R_ID = 12'h000;
  localparam [11:0] R_BUILD = 12'h004;
  localparam [11:0] R_COMMIT = 12'h008;
  localparam [11:0] R_IRQ_STATUS = 12'h00C;
  localparam [11:0] R_IRQ_ENABLE = 12'h010;
  localparam [11:0] R_IC_COMMIT = 12'h014;
  localparam [11:0] R_IC_DC = 12'h018;
  localparam [11:0] R_IC_IQ = 12'h01C;
  localparam [11:0] R_GLB_EVENT = 12'h020;
  localparam [11:0] R_GLB_ENABLE = 12'h024;
  localparam [11:0] R_OVR_COUNT = 12'h028;
  localparam [11:0] R_IC_IDX_LO = 12'h030;
  localparam [11:0] R_IC_IDX_HI = 12'h034;
  localparam [11:0] R_SAMPLE_IDX_LO = 12'h038;
  localparam [11:0] R_SAMPLE_IDX_HI = 12'h03C;
  localparam [11:0] R_LANE0_LOAD = 12'h040;
  localparam [11:0] R_LANE1_LOAD = 12'h044;
  localparam integer C_FREQ = 'h00;
  localparam integer C_DECIM = 'h04;
  localparam integer C_MODE = 'h08;
  localparam integer C_LOOP = 'h0C;
  localparam integer C_SYNC = 'h10;
  localparam integer C_EQ = 'h14;
  localparam integer C_AGC = 'h18;
  localparam integer C_STATUS = 'h1C;
  localparam integer C_MER = 'h20;
  localparam integer C_CMT_LO = 'h24;
  localparam integer C_CMT_HI = 'h28;
  localparam integer C_RST_LO = 'h2C;
  localparam integer C_RST_HI = 'h30;
  localparam integer C_DROPS = 'h34;
  localparam integer C_ERRS = 'h38;
  localparam integer C_EVENT = 'h3C;

  function automatic [11:0] ch_addr(input integer ch, input integer off);
    ch_addr = 12'h100 + ch * 12'h40 + off[11:0];
  endfunction

  // clock, reset
  logic clk = 1'b0;
  logic rst_n_raw = 1'b1;
  wire  rst_n;
  always #1.25 clk = ~clk;
  longint cyc = 0;
  always @(posedge clk) cyc <= cyc + 1;

  mcd_rst_sync u_rst_sync (
      .clk(clk),
      .rst_n_in(rst_n_raw),
      .rst_n_out(rst_n)
  );

  // apb
  logic psel = 0, penable = 0, pwrite = 0;
  logic [11:0] paddr = 0;
  logic [31:0] pwdata = 0;
  logic [ 3:0] pstrb = 0;
  wire  [31:0] prdata;
  wire pready, pslverr, irq;

  // front end model
  logic in_vld = 0;
  logic [47:0] in_idx = 0;
  logic in_ovr = 0;
  logic in_ic_done = 0;
  wire [15:0] ctl_ic_dc_i, ctl_ic_dc_q, ctl_ic_gain, ctl_ic_phase;
  wire ctl_ic_commit;

  wire [N-1:0] ctl_tok_stb, ctl_tok_flush, ctl_tok_restart, ctl_gate, ctl_lane, ctl_sync_en;
  wire [N*6-1:0] ctl_sync_t;
  wire [N*4-1:0] ctl_tok_epoch;
  wire [N*32-1:0] ctl_freq, ctl_sync, ctl_loop, ctl_eq, ctl_agc;
  wire [N*7-1:0] ctl_cic_r;
  wire [N*3-1:0] ctl_hb, ctl_hold_w;
  wire [N*20-1:0] ctl_sps;
  wire [N*2-1:0] ctl_mod;
  wire [N*8-1:0] ctl_mf_gdelay;
  wire [N*32-1:0] ctl_mf_fstep;
  wire ctl_mf_load_vld;
  wire [4:0] ctl_mf_load_ch;
  wire [5:0] ctl_mf_load_rolloff;
  wire [0:0] ctl_mf_load_lane;
  logic [N-1:0] sched_ovf = 0, out_drop = 0, out_half = '1;
  wire [N-1:0] ctl_out_drop;
  logic [L-1:0] demap_vld = 0, demap_lock = 0, demap_track = 0, demap_slip = 0, demap_mer_vld = 0;
  logic [L-1:0] demap_carlock = 0;
  logic [L*13-1:0] demap_hdr = 0;
  logic [ L*5-1:0] demap_mer_ch = 0;
  logic [L*16-1:0] demap_mer = 0;

  mcd_ctl #(
      .NUM_CHANNELS(N),
      .NUM_LANES(L)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(3'd0),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .in_vld(in_vld),
      .in_idx(in_idx),
      .in_ovr(in_ovr),
      .in_ic_done(in_ic_done),
      .ctl_ic_dc_i(ctl_ic_dc_i),
      .ctl_ic_dc_q(ctl_ic_dc_q),
      .ctl_ic_gain(ctl_ic_gain),
      .ctl_ic_phase(ctl_ic_phase),
      .ctl_ic_commit(ctl_ic_commit),
      .ctl_tok_stb(ctl_tok_stb),
      .ctl_tok_flush(ctl_tok_flush),
      .ctl_tok_restart(ctl_tok_restart),
      .ctl_tok_epoch(ctl_tok_epoch),
      .ctl_gate(ctl_gate),
      .ctl_freq(ctl_freq),
      .ctl_cic_r(ctl_cic_r),
      .ctl_hb(ctl_hb),
      .ctl_sps(ctl_sps),
      .ctl_mod(ctl_mod),
      .ctl_lane(ctl_lane),
      .ctl_sync_en(ctl_sync_en),
      .ctl_sync_t(ctl_sync_t),
      .ctl_sync(ctl_sync),
      .ctl_loop(ctl_loop),
      .ctl_eq(ctl_eq),
      .ctl_agc(ctl_agc),
      .ctl_hold_w(ctl_hold_w),
      .ctl_mf_fstep(ctl_mf_fstep),
      .ctl_mf_gdelay(ctl_mf_gdelay),
      .ctl_mf_load_vld(ctl_mf_load_vld),
      .ctl_mf_load_ch(ctl_mf_load_ch),
      .ctl_mf_load_rolloff(ctl_mf_load_rolloff),
      .ctl_mf_load_lane(ctl_mf_load_lane),
      .sched_ovf(sched_ovf),
      .out_drop(out_drop),
      .out_half(out_half),
      .ctl_out_drop(ctl_out_drop),
      .demap_vld(demap_vld),
      .demap_hdr(demap_hdr),
      .demap_lock(demap_lock),
      .demap_carlock(demap_carlock),
      .demap_track(demap_track),
      .demap_slip(demap_slip),
      .demap_mer_vld(demap_mer_vld),
      .demap_mer_ch(demap_mer_ch),
      .demap_mer(demap_mer)
  );

  // test control
  string test_name;
  int seed;
  int errors = 0;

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

  // sample acceptance model of mcd_in: accepted in cycle c, delivered in c + 3
  int gap_pct = 0;
  logic [1:0] acc_pipe = 0;
  logic [47:0] acc_count = 0;
  longint acc_cycle[$];
  logic ic_pending = 0;
  logic [1:0] ic_pipe = 0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_pipe <= 0;
      ic_pipe <= 0;
      ic_pending <= 0;
      acc_cycle.delete();
    end else begin
      logic acc;
      logic icd;
      acc = ($urandom_range(99) >= gap_pct);
      icd = acc && (ic_pending || ctl_ic_commit);
      if (ctl_ic_commit && !acc) ic_pending <= 1;
      else if (acc) ic_pending <= 0;
      acc_pipe <= {acc_pipe[0], acc};
      ic_pipe  <= {ic_pipe[0], icd};
      if (acc) acc_cycle.push_back(cyc);
    end
  end
  // drive the delivered sample for the cycle after each edge
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_vld <= 0;
      in_idx <= 0;
      in_ic_done <= 0;
      acc_count <= 0;
    end else begin
      in_vld <= acc_pipe[1];
      in_ic_done <= ic_pipe[1];
      if (acc_pipe[1]) begin
        in_idx <= acc_count;
        acc_count <= acc_count + 1;
      end
    end
  end

  // apb master, every access starts after a rising edge
  // The accesses are driven by one process and the tasks only post them,
  // because Verilator inlines every task call into the test coroutine and
  // hundreds of inlined accesses made one function too big to compile.
  typedef enum {
    APB_READ,
    APB_WRITE,
    APB_WRITE_SEQ
  } apb_kind_t;
  apb_kind_t apb_kind;
  logic [11:0] apb_addr[$];
  logic [31:0] apb_data[$];
  logic [3:0] apb_strb;
  longint apb_time[$];
  logic [31:0] apb_rdata;
  logic apb_err;
  int apb_posted = 0;
  int apb_served = 0;

  task automatic apb_post();
    apb_posted++;
    wait (apb_served == apb_posted);
  endtask

  task automatic apb_write(input [11:0] addr, input [31:0] data, input [3:0] strb = 4'hF,
                           output longint t, output logic err);
    apb_kind = APB_WRITE;
    apb_addr = '{addr};
    apb_data = '{data};
    apb_strb = strb;
    apb_post();
    t = apb_time[0];
    err = apb_err;
  endtask

  // write transfers with no idle cycle between them, psel stays high
  task automatic apb_write_seq(input logic [11:0] addr[$], input logic [31:0] data[$],
                               output longint t[$]);
    apb_kind = APB_WRITE_SEQ;
    apb_addr = addr;
    apb_data = data;
    apb_post();
    t = apb_time;
  endtask

  task automatic apb_read(input [11:0] addr, output [31:0] data, output logic err,
                          output longint t);
    apb_kind = APB_READ;
    apb_addr = '{addr};
    apb_post();
    data = apb_rdata;
    err = apb_err;
    t = apb_time[0];
  endtask

  initial
    forever begin
      wait (apb_served != apb_posted);
      apb_time.delete();
      case (apb_kind)
        APB_WRITE: begin
          @(posedge clk);
          #0.1;
          psel = 1;
          penable = 0;
          pwrite = 1;
          paddr = apb_addr[0];
          pwdata = apb_data[0];
          pstrb = apb_strb;
          @(posedge clk);
          #0.1;
          penable = 1;
          apb_time.push_back(cyc);
          @(negedge clk);
          apb_err = pslverr;
          check(pready === 1'b1, "pready low in access");
          @(posedge clk);
          #0.1;
          psel = 0;
          penable = 0;
          pwrite = 0;
          pstrb = 0;
        end
        APB_WRITE_SEQ: begin
          @(posedge clk);
          #0.1;
          psel = 1;
          pwrite = 1;
          pstrb = 4'hF;
          foreach (apb_addr[i]) begin
            penable = 0;
            paddr = apb_addr[i];
            pwdata = apb_data[i];
            @(posedge clk);
            #0.1;
            penable = 1;
            apb_time.push_back(cyc);
            @(negedge clk);
            check(pready === 1'b1, "pready low in access");
            check(!pslverr, $sformatf("pslverr on write to %03h", apb_addr[i]));
            @(posedge clk);
            #0.1;
          end
          psel = 0;
          penable = 0;
          pwrite = 0;
          pstrb = 0;
        end
        APB_READ: begin
          @(posedge clk);
          #0.1;
          psel = 1;
          penable = 0;
          pwrite = 0;
          paddr = apb_addr[0];
          pstrb = 0;
          @(negedge clk);
          check(prdata === 32'd0, "prdata not zero in setup phase");
          @(posedge clk);
          #0.1;
          penable = 1;
          apb_time.push_back(cyc);
          @(negedge clk);
          apb_rdata = prdata;
          apb_err = pslverr;
          @(posedge clk);
          #0.1;
          psel = 0;
          penable = 0;
        end
      endcase
      apb_served++;
    end

  task automatic wr(input [11:0] addr, input [31:0] data, input [3:0] strb = 4'hF);
    longint t;
    logic   err;
    apb_write(addr, data, strb, t, err);
    check(!err, $sformatf("pslverr on write to %03h", addr));
  endtask

  task automatic rd(input [11:0] addr, output [31:0] data);
    logic   err;
    longint t;
    apb_read(addr, data, err, t);
    check(!err, $sformatf("pslverr on read of %03h", addr));
  endtask

  task automatic expect_rd(input [11:0] addr, input [31:0] exp, input string what);
    logic [31:0] v;
    rd(addr, v);
    check(v === exp, $sformatf("%s: read %03h = %08h, expected %08h", what, addr, v, exp));
  endtask

  // wait for the access phase to fall in a given cycle, then read
  task automatic read_at(input [11:0] addr, input longint at, output [31:0] data);
    logic   err;
    longint t;
    while (cyc < at - 2) begin
      @(posedge clk);
      #0.1;
    end
    apb_read(addr, data, err, t);
    check(t == at, $sformatf("read_at scheduling %0d vs %0d", t, at));
  endtask

  task automatic do_reset();
    #0.3;
    rst_n_raw = 0;
    psel = 0;
    penable = 0;
    repeat (3) @(posedge clk);
    #0.3;
    rst_n_raw = 1;
    while (rst_n !== 1'b1) @(posedge clk);
  endtask

  task automatic idle(input int n);
    repeat (n) @(posedge clk);
  endtask

  // ---------------------------------------------------------------
  // reference arithmetic, written from the interface specification
  // ---------------------------------------------------------------

  typedef struct {
    logic [31:0] freq;
    int r, hb;
    longint sps;  // q4.16
    int md, rolloff, lane, sync_en, sync_t, off;
    logic [31:0] sync;
  } set_t;

  function automatic logic [31:0] decim_val(input int r, input int hb, input longint sps);
    decim_val = (r & 32'h7F) | ((hb & 7) << 8) | ((sps & 32'hFFFFF) << 12);
  endfunction

  function automatic logic [31:0] mode_val(input int md, input int rolloff, input int lane,
                                           input int sync_en, input int sync_t, input int off);
    mode_val = (md & 3) | ((rolloff & 63) << 8) | ((lane & 1) << 16) | ((sync_en & 1) << 17) |
        ((sync_t & 63) << 24) | ((off & 1) << 31);
  endfunction

  // largest count of equal or of different entry pairs of the word at a shift of 1 to 31
  function automatic int overlap(input logic [31:0] w);
    int best, differ;
    best = 0;
    for (int sh = 1; sh < 32; sh++) begin
      differ = $countones((w ^ (w >> sh)) & (32'hFFFF_FFFF >> sh));
      best = (differ > best) ? differ : best;
      best = (32 - sh - differ > best) ? 32 - sh - differ : best;
    end
    return best;
  endfunction

  function automatic int contrib(input int r);
    contrib = (4096 + r - 1) / r;
  endfunction

  function automatic longint p_q16(input set_t s);
    p_q16 = longint'(s.r) * (longint'(1) << s.hb) * s.sps;
  endfunction

  // expected refusal reason or 0 for an accept, against the model loads
  function automatic int admit(input set_t s, input set_t c, input int c_en, ref int load[2]);
    longint p;
    int w, old_same;
    if (s.off) return 0;
    p = p_q16(s);
    if (s.r < 2 || s.r > 64 || s.hb > 4 || s.sps < 135301 || s.sps > 327680 || s.rolloff < 5 ||
        s.rolloff > 35 || s.md == 3 || s.lane >= L || p < 10 * 65536 || p > 4000 * 65536)
      return 3;
    if (s.sync_en && (s.sync_t < 17 || s.sync_t > 32)) return 3;
    if (s.sync_en && overlap(s.sync) >= s.sync_t) return 5;
    w = (1 << s.hb) * int'((s.sps * 31) / (32 * 65536));
    if (s.r * w < 8) return 2;
    old_same = (c_en && c.lane == s.lane) ? contrib(c.r) : 0;
    if (load[s.lane] - old_same + contrib(s.r) > 3686) return 1;
    return 0;
  endfunction

  function automatic void apply_load(input set_t s, input set_t c, input int c_en, ref int load[2]);
    if (c_en) load[c.lane] -= contrib(c.r);
    if (!s.off) load[s.lane] += contrib(s.r);
  endfunction

  function automatic int holdw(input set_t s);
    int w;
    w = (1 << s.hb) * int'((s.sps * 31) / (32 * 65536));
    return (w > 7) ? 7 : w;
  endfunction

  // coarse derotator step and delay in 2-sps items, from the interface section Commits
  localparam int GD2[5] = '{35, 96, 202, 410, 826};
  function automatic int mf_gdelay(input set_t s);
    longint d2, p;
    d2 = 5 * (s.r - 1) + s.r * GD2[s.hb];
    p = p_q16(s);
    mf_gdelay = int'(((d2 << 17) + p) / (2 * p));
  endfunction

  function automatic logic [31:0] mf_fstep(input set_t s, input logic [31:0] old_freq);
    longint df, mag;
    df = longint'($signed(s.freq - old_freq));
    mag = ((df < 0 ? -df : df) * p_q16(s) + 65536) >> 17;
    mf_fstep = 32'(df < 0 ? -mag : mag);
  endfunction

  function automatic bit hitless_ok(input set_t s, input logic [31:0] old_freq);
    longint df;
    df = longint'($signed(s.freq - old_freq));
    if (df < 0) df = -df;
    hitless_ok = (df * p_q16(s) <= 64'd2814749767106);
  endfunction

  task automatic write_set(input int ch, input set_t s);
    wr(ch_addr(ch, C_FREQ), s.freq);
    wr(ch_addr(ch, C_DECIM), decim_val(s.r, s.hb, s.sps));
    wr(ch_addr(ch, C_MODE), mode_val(s.md, s.rolloff, s.lane, s.sync_en, s.sync_t, s.off));
    wr(ch_addr(ch, C_SYNC), s.sync);
  endtask

  function automatic set_t bring_up(input int lane);
    set_t s;
    s.freq = 32'h0F00_0000;
    s.r = 8;
    s.hb = 1;
    s.sps = 4 * 65536;
    s.md = 2;
    s.rolloff = 20;
    s.lane = lane;
    s.sync_en = 1;
    s.sync_t = 30;
    s.sync = 32'h1ACF_FC1D;
    s.off = 0;
    return s;
  endfunction

  // ---------------------------------------------------------------
  // monitors: token strobes and matched-filter loads
  // ---------------------------------------------------------------

  typedef struct {
    longint cyc;
    int ch;
    bit flush, restart;
    int epoch;
    longint idx;
  } stb_t;
  stb_t stb_log[$];
  typedef struct {
    longint cyc;
    int ch, rolloff, lane;
  } load_t;
  load_t load_log[$];
  int ovf_pulse_log[$];

  always @(negedge clk) begin
    if (rst_n) begin
      for (int ch = 0; ch < N; ch++) begin
        if (ctl_tok_stb[ch]) begin
          stb_t e;
          check(in_vld, "strobe without in_vld");
          e.cyc = cyc;
          e.ch = ch;
          e.flush = ctl_tok_flush[ch];
          e.restart = ctl_tok_restart[ch];
          e.epoch = ctl_tok_epoch[ch*4+:4];
          e.idx = in_idx;
          stb_log.push_back(e);
        end
        if (ctl_out_drop[ch]) ovf_pulse_log.push_back(ch);
      end
      if (ctl_mf_load_vld) begin
        load_t l;
        l.cyc = cyc;
        l.ch = ctl_mf_load_ch;
        l.rolloff = ctl_mf_load_rolloff;
        l.lane = ctl_mf_load_lane;
        load_log.push_back(l);
      end
    end
  end

  // first delivered sample whose acceptance is in cycle from or later, as index and cycle
  function automatic longint first_idx_from(input longint from);
    for (int i = 0; i < acc_cycle.size(); i++) if (acc_cycle[i] >= from) return i;
    return -1;
  endfunction

  // wait until the strobe of channel ch shows up, at most max cycles
  task automatic wait_stb(input int ch, input int max, output stb_t e);
    int n0;
    n0 = 0;
    repeat (max) begin
      @(posedge clk);
      foreach (stb_log[i]) begin
        if (stb_log[i].ch == ch) begin
          e = stb_log[i];
          stb_log.delete(i);
          return;
        end
      end
    end
    fail($sformatf("no token strobe for channel %0d", ch));
  endtask

  // ---------------------------------------------------------------
  // lane model: demapper items of the channels
  // ---------------------------------------------------------------

  int tuner_epoch[N];

  task automatic send_item(input int ch, input bit tok, input bit restart, input int epoch,
                           input bit lock = 0, input bit slip = 0, input bit carlock = 0);
    @(posedge clk);
    #0.1;
    demap_vld[0] = 1;
    demap_hdr[12:0] = {5'(ch), 4'(epoch), 1'b0, restart, 1'b0, tok};
    demap_lock[0] = lock;
    demap_carlock[0] = carlock;
    demap_slip[0] = slip;
    @(posedge clk);
    #0.1;
    demap_vld[0] = 0;
    demap_lock[0] = 0;
    demap_carlock[0] = 0;
    demap_slip[0] = 0;
  endtask

  // the tuner raises tok unless a restart keeps its epoch
  function automatic bit tuner_tok(input stb_t e);
    bit tok;
    tok = !e.restart || (e.epoch != tuner_epoch[e.ch]);
    if (tok) tuner_epoch[e.ch] = e.epoch;
    return tok;
  endfunction

  // ---------------------------------------------------------------
  // tests
  // ---------------------------------------------------------------

  `include "tb_regs.svh"
  `include "tb_commit.svh"
  `include "tb_busy.svh"
  `include "tb_sync.svh"
  `include "tb_counters.svh"

  // Each test runs in a process of its own, which Verilator emits as a
  // function of its own. With every test in one process gcc spent over 18
  // minutes on that one function.
  task automatic begin_test(input string name, output bit run);
    if (!$value$plusargs("test=%s", test_name)) test_name = "ctl_regs";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    run = test_name == name;
    if (!run) return;
    void'($urandom(seed));
    for (int i = 0; i < N; i++) begin
      tuner_epoch[i] = 0;
    end
    do_reset();
  endtask

  task automatic end_test();
    idle(20);
    $display("TEST PASSED");
    $finish;
  endtask

`define TB_TEST(name, body) \
  initial begin \
    bit run; \
    begin_test(name, run); \
    if (run) begin \
      body(); \
      end_test(); \
    end \
  end

  `TB_TEST("ctl_regs", test_regs)
  `TB_TEST("ctl_reset", test_reset)
  `TB_TEST("ctl_admit", test_admit)
  `TB_TEST("ctl_commit_timing", test_commit_timing)
  `TB_TEST("ctl_commit_queue", test_commit_queue)
  `TB_TEST("ctl_hitless", test_hitless)
  `TB_TEST("ctl_busy", test_busy)
  `TB_TEST("ctl_race", test_race)
  `TB_TEST("ctl_commit_wide", test_commit_wide)
  `TB_TEST("ctl_shadow", test_shadow)
  `TB_TEST("ctl_restart", test_restart)
  `TB_TEST("ctl_ic", test_ic)
  `TB_TEST("ctl_sync_threshold", test_sync_threshold)
  `TB_TEST("ctl_overlap", test_overlap)
  `TB_TEST("ctl_overlap_order", test_overlap_order)
  `TB_TEST("ctl_sync_commit", test_sync_commit)
  `TB_TEST("ctl_carlock", test_carlock)
  `TB_TEST("ctl_counters", test_counters)

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "ctl_regs";
    if (!(test_name inside {"ctl_regs", "ctl_reset", "ctl_admit", "ctl_commit_timing",
                            "ctl_commit_queue", "ctl_hitless", "ctl_busy", "ctl_race",
                            "ctl_commit_wide", "ctl_shadow", "ctl_restart", "ctl_ic",
                            "ctl_sync_threshold", "ctl_overlap", "ctl_overlap_order",
                            "ctl_sync_commit", "ctl_carlock", "ctl_counters"}))
      fail({"unknown test ", test_name});
  end

endmodule
