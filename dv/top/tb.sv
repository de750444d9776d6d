`timescale 1ns / 1ps

module tb;

  import "DPI-C" function int mcd_dpi_setup(
    input string test,
    input int seed,
    input int num_channels,
    input int num_lanes
  );
  import "DPI-C" function int mcd_dpi_num_ops();
  import "DPI-C" function void mcd_dpi_op(
    input  int k,
    output int kind,
    output int addr,
    output int data,
    output int mask
  );
  import "DPI-C" function int mcd_dpi_rand_valid();
  import "DPI-C" function int mcd_dpi_rand_ready();
  import "DPI-C" function void mcd_dpi_next_sample(
    output int tdata,
    output int tuser
  );
  import "DPI-C" function longint mcd_dpi_accepted();
  import "DPI-C" function void mcd_dpi_accept(
    input longint cycle,
    input int tdata,
    input int tuser
  );
  import "DPI-C" function void mcd_dpi_apb_write(
    input longint cycle,
    input int addr,
    input int data,
    input int strb
  );
  import "DPI-C" function void mcd_dpi_cmt_idx(
    input int ch,
    input longint idx
  );
  import "DPI-C" function void mcd_dpi_beat(
    input longint cycle,
    input int tdest,
    input int tdata,
    input int tuser
  );
  import "DPI-C" function void mcd_dpi_mer_read(
    input int ch,
    input int value
  );
  import "DPI-C" function void mcd_dpi_reset();
  import "DPI-C" function void mcd_dpi_ovr(input int value);
  import "DPI-C" function void mcd_dpi_ovr_read(
    input longint cycle,
    input int value
  );
  import "DPI-C" function void mcd_dpi_sample_idx(
    input longint cycle,
    input int value
  );
  import "DPI-C" function void mcd_dpi_ic_idx(input longint idx);
  import "DPI-C" function void mcd_dpi_adm(
    input int ch,
    input int status,
    input int event_bits
  );
  import "DPI-C" function void mcd_dpi_timed_read(
    input longint cycle,
    input int addr,
    input int ch,
    input int value
  );
  import "DPI-C" function void mcd_dpi_load(
    input int lane,
    input int value
  );
  import "DPI-C" function void mcd_dpi_report(
    input int ch,
    input int status,
    input int errs,
    input int drops,
    input int event_bits,
    input longint rst_idx
  );
  import "DPI-C" function void mcd_dpi_event_read(
    input int ch,
    input longint cycle,
    input int event_bits
  );
  import "DPI-C" function void mcd_dpi_not_busy(
    input int ch,
    input int status,
    input int polls
  );
  import "DPI-C" function void mcd_dpi_sched_stats(
    input int depth,
    input int occupancy,
    input longint wait_cycles
  );
  import "DPI-C" function void mcd_dpi_status(
    input longint cycle,
    input int ch,
    input int value
  );
  import "DPI-C" function void mcd_dpi_drops_read(
    input longint cycle,
    input int ch,
    input int value
  );
  import "DPI-C" function int mcd_dpi_input_limit();
  import "DPI-C" function int mcd_dpi_check(output string msg);
  import "DPI-C" function void mcd_dpi_fail(input string why);

  localparam integer NUM_CHANNELS = `MCD_NUM_CHANNELS;
  localparam integer NUM_LANES = `MCD_NUM_LANES;

  // operations from the model side
  localparam integer OP_WRITE = 0;
  localparam integer OP_WAIT = 1;
  localparam integer OP_READ_CMT = 2;
  localparam integer OP_CHECK = 3;
  localparam integer OP_RESET = 4;
  localparam integer OP_RUN = 5;
  localparam integer OP_DRAIN = 6;
  localparam integer OP_READ_MER = 7;
  localparam integer OP_READ_ZERO = 8;
  localparam integer OP_RUN_TO = 9;
  localparam integer OP_WRITE_STRB = 10;
  localparam integer OP_READ_ERR = 11;
  localparam integer OP_WRITE_ERR = 12;
  localparam integer OP_REPORT = 13;
  localparam integer OP_READ_OVR = 14;
  localparam integer OP_CHECK_ADM = 15;
  localparam integer OP_CHECK_LOAD = 16;
  localparam integer OP_STALL = 17;
  localparam integer OP_READ_IC = 18;
  localparam integer OP_CHECK_IRQ = 19;
  localparam integer OP_POLL_BUSY = 20;
  localparam integer OP_COMMIT_BURST = 21;
  localparam integer OP_POLL_LOCK = 22;
  localparam integer OP_COMMIT_STEP = 23;
  localparam integer OP_POLL_CARLOCK = 24;
  localparam integer OP_HOLD_OUTPUT = 25;
  localparam integer OP_READ_TIMED = 26;
  localparam integer OP_CHURN = 27;

  localparam [11:0] REG_ID = 12'h000;
  localparam [11:0] REG_SAMPLE_IDX_LO = 12'h038;
  localparam [11:0] REG_SAMPLE_IDX_HI = 12'h03C;
  localparam [31:0] ID_VALUE = 32'h4D43_4401;

  logic        clk = 1'b0;
  logic        rst_n = 1'b1;

  logic        s_axis_tvalid = 1'b0;
  logic        s_axis_tready;
  logic [31:0] s_axis_tdata = '0;
  logic [ 0:0] s_axis_tuser = '0;

  logic        m_axis_tvalid;
  logic        m_axis_tready = 1'b0;
  logic [23:0] m_axis_tdata;
  logic [ 4:0] m_axis_tdest;
  logic [ 6:0] m_axis_tuser;

  logic        psel = 1'b0;
  logic        penable = 1'b0;
  logic        pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [ 3:0] pstrb = '0;
  logic [ 2:0] pprot = '0;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq;

  mcd_top #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_LANES(NUM_LANES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tuser(s_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tdest(m_axis_tdest),
      .m_axis_tuser(m_axis_tuser),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq)
  );

  always #1.25 clk = ~clk;

  string test_name;
  int seed;
  int apb_waits = 0;
  longint cycle = 0;
  longint watchdog_limit = 0;
  int release_edges = 0;
  bit in_enable = 1'b0;
  bit first_valid = 1'b0;
  bit out_held = 1'b0;
  bit in_taken = 1'b0;
  bit out_stall = 1'b0;
  logic [34:0] out_prev;
  longint access_cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) release_edges <= 0;
    else if (release_edges < 3) release_edges <= release_edges + 1;
  end

  task automatic fail(input string why);
    $display("TEST FAILED: %s (seed %0d, test %s, cycle %0d)", why, seed, test_name, cycle);
    $fatal(1, "test failed");
  endtask

  // watchdog
  always @(posedge clk) begin
    if (watchdog_limit != 0 && cycle > watchdog_limit) fail("watchdog expired");
  end

  // ports in reset and in the two cycles of the synchronizer
  always @(negedge clk) begin
    #0.2;
    if (!rst_n || release_edges < 2) begin
      if (s_axis_tready !== 1'b0) fail("s_axis_tready not low in reset");
      if (pready !== 1'b0) fail("pready not low in reset");
      if (m_axis_tvalid !== 1'b0) fail("m_axis_tvalid not low in reset");
      if (pslverr !== 1'b0) fail("pslverr not low in reset");
      if (irq !== 1'b0) fail("irq not low in reset");
    end else if (release_edges == 2) begin
      // both ready outputs are registers set by the edge that ends reset
      if (s_axis_tready !== 1'b0) fail("s_axis_tready high in the first cycle after reset");
      if (pready !== 1'b0) fail("pready high in the first cycle after reset");
    end else begin
      if (s_axis_tready !== 1'b1) fail("s_axis_tready low out of reset");
      if (pready !== 1'b1) fail("pready low out of reset");
    end
  end

  // sample input, with tvalid gaps on request
  always @(negedge clk) begin
    int tdata;
    int tuser;
    if (in_enable && rst_n) begin
      if (s_axis_tvalid && !in_taken) begin
        // held sample, not yet taken
      end else if (first_valid || mcd_dpi_rand_valid() != 0) begin
        mcd_dpi_next_sample(tdata, tuser);
        s_axis_tdata  <= tdata;
        s_axis_tuser  <= tuser[0];
        s_axis_tvalid <= 1'b1;
      end else begin
        s_axis_tvalid <= 1'b0;
      end
      first_valid <= 1'b0;
    end else begin
      s_axis_tvalid <= 1'b0;
    end
    // tready is a register, so its value here is the one the next rising edge samples
    #0.2;
    in_taken = s_axis_tvalid && s_axis_tready && rst_n;
    if (in_taken) mcd_dpi_accept(cycle, s_axis_tdata, 32'(s_axis_tuser));
  end

  // output monitor with random backpressure
  always @(negedge clk) begin
    m_axis_tready <= !out_stall && mcd_dpi_rand_ready() != 0;
    #0.2;
    if (rst_n) begin
      if (out_held && !(m_axis_tvalid && {m_axis_tdest, m_axis_tuser, m_axis_tdata} == out_prev))
        fail("m_axis changed while tvalid waited for tready");
      if (m_axis_tvalid && m_axis_tready)
        mcd_dpi_beat(cycle, 32'(m_axis_tdest), 32'(m_axis_tdata), 32'(m_axis_tuser));
      if (^{m_axis_tvalid, m_axis_tdata, m_axis_tdest, m_axis_tuser} === 1'bx && m_axis_tvalid)
        fail("unknown bit on m_axis");
      out_held = m_axis_tvalid && !m_axis_tready;
      out_prev = {m_axis_tdest, m_axis_tuser, m_axis_tdata};
    end else begin
      out_held = 1'b0;
    end
  end

  // reserved bits of every mapped register
  function automatic logic [31:0] reserved_bits(input logic [11:0] addr);
    logic [11:0] word = {addr[11:2], 2'b00};
    logic [31:0] channels = NUM_CHANNELS >= 32 ? 32'hFFFF_FFFF : (32'h1 << NUM_CHANNELS) - 1;
    if (word >= 12'h100) begin
      case (word[5:0])
        6'h04: return 32'h0000_0880;
        6'h08: return ~32'hBF03_3F03;
        6'h0C: return 32'hFF00_0000;
        6'h14: return 32'hFFFF_FE00;
        6'h18: return 32'hFFF0_0000;
        6'h1C: return 32'hFFFF_C000;
        6'h20, 6'h28, 6'h30, 6'h34: return 32'hFFFF_0000;
        6'h3C: return 32'hFFFF_FFC0;
        default: return 32'h0;
      endcase
    end
    case (word)
      12'h004: return ~32'h0000_033F;
      12'h008, 12'h014: return 32'hFFFF_FFFF;
      12'h00C, 12'h010: return ~channels;
      12'h020, 12'h024: return 32'hFFFF_FFFE;
      12'h034, 12'h03C: return 32'hFFFF_0000;
      default: return 32'h0;
    endcase
  endfunction

  // apb4 access, setup then access phase
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit slverr);
    @(negedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    // paddr[1:0] and pprot are ignored by the block, so they are varied on every access
    paddr <= {addr[11:2], 2'(cycle >> 1)};
    pprot <= 3'(cycle ^ (cycle >> 2));
    pwdata <= wdata;
    pstrb <= write ? strb : 4'h0;
    @(negedge clk);
    penable <= 1'b1;
    #0.2;
    apb_waits = 0;
    while (pready !== 1'b1) begin
      apb_waits++;
      @(negedge clk);
      #0.2;
    end
    rdata  = prdata;
    slverr = pslverr;
    access_cycle = cycle;
    if (write && !slverr) mcd_dpi_apb_write(cycle, 32'(addr), wdata, 32'(strb));
    if (!write && !slverr && {addr[11:2], 2'b00} == 12'h028) mcd_dpi_ovr_read(cycle, rdata);
    if (!write && !slverr && {addr[11:2], 2'b00} == REG_SAMPLE_IDX_LO) mcd_dpi_sample_idx(cycle, rdata);
    if (!write && !slverr && addr >= 12'h100 && addr[5:2] == 4'hD)
      mcd_dpi_drops_read(cycle, 32'((addr - 12'h100) >> 6), rdata);
    if (!write && !slverr && (rdata & reserved_bits(addr)) != 0)
      mcd_dpi_fail($sformatf(
                   "register 0x%03x read 0x%08x with reserved bits 0x%08x set",
                   addr,
                   rdata,
                   rdata & reserved_bits(addr)
                   ));
    // every STATUS read goes to the model, which checks every field
    if (!write && !slverr && addr >= 12'h100 && addr[5:0] == 6'h1C)
      mcd_dpi_status(cycle, 32'((addr - 12'h100) >> 6), rdata);
    @(posedge clk);
    #0.2;
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    bit slverr;
    apb(1'b1, addr, data, 4'hF, rdata, slverr);
    if (slverr) fail($sformatf("pslverr on write to 0x%03x", addr));
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data);
    bit slverr;
    apb(1'b0, addr, 32'h0, 4'h0, data, slverr);
    if (slverr) fail($sformatf("pslverr on read of 0x%03x", addr));
    if (^data === 1'bx) fail($sformatf("unknown bit in read of 0x%03x", addr));
  endtask

  // reset, then an apb read and a sample in the first cycle after it; both wait one cycle for
  // their ready
  task automatic reset_block(input int cycles, input bit first);
    logic [31:0] id;
    @(posedge clk);
    #0.5;
    rst_n = 1'b0;
    in_enable = 1'b0;
    if (!first) mcd_dpi_reset();
    repeat (cycles) @(posedge clk);
    #0.5;
    rst_n = 1'b1;
    @(posedge clk);
    #0.3;
    fork
      begin
        @(posedge clk);
        #0.3;
        in_enable   = 1'b1;
        first_valid = 1'b1;
        @(negedge clk);
        #0.3;
        if (!s_axis_tvalid || s_axis_tready) fail("sample not held in the first cycle after reset");
        @(negedge clk);
        #0.3;
        if (!(s_axis_tvalid && s_axis_tready))
          fail("no sample accepted in the second cycle after reset");
        if (mcd_dpi_accepted() != 1) fail("first sample after reset not counted");
      end
    join_none
    // setup phase in the last reset cycle, access phase in the first cycle after it
    apb_read(REG_ID, id);
    if (apb_waits != 1)
      fail($sformatf(
           "ID read in the first cycle after reset took %0d wait states, expected 1", apb_waits));
    if (id !== ID_VALUE) fail($sformatf("ID read 0x%08x in the first cycle after reset", id));
  endtask

  // reset asserted in the access phase of an apb write, with a sample offered and a beat
  // held on m_axis; the write is abandoned, as a master in the same reset does
  task automatic reset_in_flight(input logic [11:0] addr, input int cycles);
    int waited = 0;
    out_stall = 1'b1;
    do begin
      @(negedge clk);
      #0.3;
      waited++;
      if (waited > 20000) fail("no beat on m_axis to hold across the reset");
    end while (!(m_axis_tvalid && s_axis_tvalid));
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b1;
    paddr <= addr;
    pwdata <= 32'h5A5A_A5A5;
    pstrb <= 4'hF;
    @(negedge clk);
    penable <= 1'b1;
    #0.3;
    if (!(s_axis_tvalid && m_axis_tvalid && psel && penable))
      fail("reset_in_flight: a stream or the apb access is idle at the reset");
    rst_n = 1'b0;
    @(negedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
    out_stall = 1'b0;
    reset_block(cycles, 1'b0);
  endtask

  // every EVENT against IRQ_STATUS and irq, then every event and counter cleared by a write
  task automatic interrupt_sweep();
    logic [31:0] status;
    logic [31:0] enable;
    logic [31:0] glb_event;
    logic [31:0] glb_enable;
    logic [31:0] value;
    logic [31:0] pending = '0;
    bit expect_irq;

    repeat (500) @(negedge clk);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      apb_read(12'h100 + 12'(ch * 64) + 12'h3C, value);
      pending[ch] = value[5:0] != 0;
    end
    apb_read(12'h00C, status);
    apb_read(12'h010, enable);
    apb_read(12'h020, glb_event);
    apb_read(12'h024, glb_enable);
    if (status != pending)
      mcd_dpi_fail($sformatf("IRQ_STATUS 0x%08x, the EVENT registers give 0x%08x", status, pending));
    @(negedge clk);
    #0.3;
    expect_irq = (status & enable) != 0 || (glb_event[0] && glb_enable[0]);
    if (irq !== expect_irq)
      mcd_dpi_fail($sformatf(
                   "irq %b with IRQ_STATUS 0x%08x, IRQ_ENABLE 0x%08x, GLB_EVENT %0d, GLB_ENABLE %0d",
                   irq,
                   status,
                   enable,
                   glb_event[0],
                   glb_enable[0]
                   ));

    // every source enabled
    apb_write(12'h010, 32'hFFFF_FFFF);
    apb_write(12'h024, 32'h1);
    @(negedge clk);
    #0.3;
    expect_irq = status != 0 || glb_event[0];
    if (irq !== expect_irq)
      mcd_dpi_fail($sformatf("irq %b with every source enabled, IRQ_STATUS 0x%08x, GLB_EVENT %0d", irq, status,
                             glb_event[0]));

    // w1c of every event, rc of every counter, with data that does not matter
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      apb_write(12'h100 + 12'(ch * 64) + 12'h3C, 32'h0000_003F);
      apb_write(12'h100 + 12'(ch * 64) + 12'h34, 32'h0);
      apb_write(12'h100 + 12'(ch * 64) + 12'h38, 32'hFFFF_FFFF);
      apb_read(12'h100 + 12'(ch * 64) + 12'h3C, value);
      if (value != 0) mcd_dpi_fail($sformatf("channel %0d: EVENT 0x%08x after writing ones", ch, value));
      apb_read(12'h100 + 12'(ch * 64) + 12'h34, value);
      if (value != 0) mcd_dpi_fail($sformatf("channel %0d: DROPS 0x%08x after a write", ch, value));
      apb_read(12'h100 + 12'(ch * 64) + 12'h38, value);
      if (value != 0) mcd_dpi_fail($sformatf("channel %0d: ERRS 0x%08x after a write", ch, value));
    end
    apb_write(12'h020, 32'h1);
    apb_read(12'h00C, status);
    apb_read(12'h020, glb_event);
    if (status != 0 || glb_event != 0)
      mcd_dpi_fail($sformatf("IRQ_STATUS 0x%08x, GLB_EVENT 0x%08x after every event was cleared", status,
                             glb_event));
    @(negedge clk);
    #0.3;
    if (irq !== 1'b0) mcd_dpi_fail("irq high after every event was cleared");
    apb_write(12'h010, 32'h0);
    apb_write(12'h024, 32'h0);
  endtask

  initial begin
    int kind;
    int addr;
    int data;
    int mask;
    logic [31:0] value;
    logic [31:0] hi;
    logic [31:0] errs;
    logic [31:0] drops;
    logic [31:0] events;
    logic [31:0] rst_lo;
    bit slverr;
    string msg;

    if (!$value$plusargs("test=%s", test_name)) test_name = "bringup_8psk_lane0";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    // rst_n starts high and falls after time zero, because the synchronizer flops
    // clear only on a falling edge, and a pair that powered up high would keep the
    // logic out of reset up to the first clock edge
    #0.5 rst_n = 1'b0;
    if (mcd_dpi_setup(test_name, seed, NUM_CHANNELS, NUM_LANES) == 0) fail("unknown test");
    watchdog_limit = 64'(mcd_dpi_input_limit()) * 3 + 200000;

    reset_block(5, 1'b1);

    for (int k = 0; k < mcd_dpi_num_ops(); k++) begin
      mcd_dpi_op(k, kind, addr, data, mask);
      case (kind)
        OP_WRITE: apb_write(addr[11:0], data);
        OP_WAIT: repeat (data) @(negedge clk);
        OP_READ_CMT: begin
          apb_read(12'h100 + 12'(addr * 64) + 12'h24, value);
          apb_read(12'h100 + 12'(addr * 64) + 12'h28, hi);
          mcd_dpi_cmt_idx(addr, longint'({hi[15:0], value}));
        end
        OP_CHECK: begin
          apb_read(addr[11:0], value);
          // register mismatches are reported at the end, so that the scoreboard still runs
          if ((value & mask) != (data & mask))
            mcd_dpi_fail($sformatf(
                         "register 0x%03x read 0x%08x, expected 0x%08x under mask 0x%08x",
                         addr,
                         value,
                         data,
                         mask
                         ));
        end
        OP_RESET: begin
          if (mask[0]) reset_in_flight(addr[11:0], data);
          else reset_block(data, 1'b0);
        end
        OP_RUN: repeat (data) @(negedge clk);
        OP_RUN_TO: while (mcd_dpi_accepted() < longint'(data)) @(negedge clk);
        OP_DRAIN: begin
          in_enable = 1'b0;
          repeat (data) @(negedge clk);
        end
        OP_READ_MER: begin
          apb_read(12'h100 + 12'(addr * 64) + 12'h20, value);
          mcd_dpi_mer_read(addr, value);
        end
        OP_READ_ZERO: begin
          apb_read(addr[11:0], value);
          if (value != 0)
            mcd_dpi_fail($sformatf("register 0x%03x read 0x%08x, expected zero", addr, value));
        end
        OP_WRITE_STRB: begin
          apb(1'b1, addr[11:0], data, mask[3:0], value, slverr);
          if (slverr) fail($sformatf("pslverr on write to 0x%03x", addr));
        end
        OP_READ_ERR: begin
          apb(1'b0, addr[11:0], 32'h0, 4'h0, value, slverr);
          if (!slverr || value !== 32'h0)
            fail($sformatf("read of unmapped 0x%03x: pslverr %0d, data 0x%08x", addr, slverr, value
                 ));
        end
        OP_WRITE_ERR: begin
          apb(1'b1, addr[11:0], data, 4'hF, value, slverr);
          if (!slverr) fail($sformatf("write to unmapped 0x%03x without pslverr", addr));
        end
        OP_READ_OVR: begin
          apb_read(12'h028, value);
          mcd_dpi_ovr(value);
        end
        OP_CHECK_ADM: begin
          apb_read(12'h100 + 12'(addr * 64) + 12'h1C, value);
          apb_read(12'h100 + 12'(addr * 64) + 12'h3C, events);
          mcd_dpi_adm(addr, value, events);
        end
        OP_READ_TIMED: begin
          apb_read(addr[11:0], value);
          mcd_dpi_timed_read(access_cycle, addr, data, value);
        end
        OP_CHECK_LOAD: begin
          apb_read(12'h040 + 12'(addr * 4), value);
          mcd_dpi_load(addr, value);
        end
        OP_READ_IC: begin
          apb_read(12'h030, value);
          apb_read(12'h034, hi);
          mcd_dpi_ic_idx(longint'({hi[15:0], value}));
        end
        OP_CHECK_IRQ: begin
          @(negedge clk);
          #0.3;
          if (irq !== data[0]) mcd_dpi_fail($sformatf("irq %b, expected %0d", irq, data[0]));
        end
        OP_POLL_BUSY: begin
          automatic int polls = 0;
          do begin
            apb_read(12'h100 + 12'(addr * 64) + 12'h1C, value);
            polls++;
          end while (value[6] && polls * 2 < data);
          if (value[6])
            fail($sformatf("channel %0d: STATUS.BUSY still set after %0d cycles", addr, data));
          mcd_dpi_not_busy(addr, value, polls);
        end
        OP_COMMIT_STEP: begin
          // commit again once STATUS shows the new epoch while the hitless step is pending
          automatic int polls = 0;
          do begin
            apb_read(12'h100 + 12'(addr * 64) + 12'h1C, value);
            polls++;
          end while (value[3:0] != data[3:0] && polls * 2 < mask);
          if (value[3:0] != data[3:0] || !value[6])
            fail($sformatf("channel %0d: STATUS 0x%08x, no pending step to commit into", addr, value));
          apb_write(12'h008, 32'(1) << addr);
        end
        OP_POLL_LOCK: begin
          do
          apb_read(12'h100 + 12'(addr * 64) + 12'h1C, value);
          while (!value[4] && mcd_dpi_accepted() < longint'(data));
          if (!value[4]) mcd_dpi_fail($sformatf("channel %0d: no LOCK by sample %0d", addr, data));
          else $display("channel %0d: LOCK read at sample %0d", addr, mcd_dpi_accepted());
        end
        OP_POLL_CARLOCK: begin
          // the channels of the mask in turn; a channel counts once it has read CARLOCK clear and then set,
          // so that a value left from before the commit is not taken
          automatic bit [31:0] cleared = '0;
          automatic bit [31:0] locked = '0;
          while (locked != addr && mcd_dpi_accepted() < longint'(data)) begin
            for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
              if (addr[ch] && !locked[ch]) begin
                apb_read(12'h100 + 12'(ch * 64) + 12'h1C, value);
                if (!value[13]) cleared[ch] = 1'b1;
                else if (cleared[ch]) begin
                  locked[ch] = 1'b1;
                  $display("channel %0d: CARLOCK read at sample %0d", ch, mcd_dpi_accepted());
                end
              end
            end
          end
          if (locked != addr)
            mcd_dpi_fail($sformatf("channels 0x%0x: no CARLOCK by sample %0d", addr & ~locked, data));
        end
        OP_COMMIT_BURST: begin
          // COMMIT writes with access phases two cycles apart, the closest apb allows
          apb_write(12'h008, addr);
          apb_write(12'h008, data);
          if (mask != 0) apb_write(12'h008, mask);
        end
        OP_STALL: begin
          automatic longint stall_end = cycle + longint'(data);
          automatic int ch = 0;
          out_stall = 1'b1;
          if (mask == 0) begin
            repeat (data) @(negedge clk);
          end else begin
            // STATUS of the channels in the mask, read in turn while the output is held
            while (cycle + 4 < stall_end) begin
              if (mask[ch]) apb_read(12'h100 + 12'(ch * 64) + 12'h1C, value);
              ch = (ch + 1) % NUM_CHANNELS;
            end
            while (cycle < stall_end) @(negedge clk);
          end
          out_stall = 1'b0;
        end
        OP_CHURN: begin
          // tready low until DROPS of the channel moves after the quiet time or the limit runs out, then
          // high long enough for its FIFO to drain to half, so that it restarts once per period
          automatic int quiet = mask & 12'hFFF;
          automatic int limit = (mask >>> 12) & 12'hFFF;
          automatic int drain = (mask >>> 24) & 8'hFF;
          for (int period = 0; period < data; period++) begin
            automatic longint start = cycle;
            automatic logic [31:0] settled;
            out_stall = 1'b1;
            while (cycle < start + longint'(quiet)) @(negedge clk);
            apb_read(12'h100 + 12'(addr * 64) + 12'h34, settled);
            do apb_read(12'h100 + 12'(addr * 64) + 12'h34, value);
            while (value == settled && cycle < start + longint'(limit));
            out_stall = 1'b0;
            repeat (drain) @(negedge clk);
          end
        end
        // tready low until a later operation releases it, so that writes can meet a full fifo
        OP_HOLD_OUTPUT: out_stall = data[0];
        OP_REPORT: begin
          apb_read(12'h100 + 12'(addr * 64) + 12'h1C, value);
          apb_read(12'h100 + 12'(addr * 64) + 12'h38, errs);
          apb_read(12'h100 + 12'(addr * 64) + 12'h34, drops);
          apb_read(12'h100 + 12'(addr * 64) + 12'h3C, events);
          mcd_dpi_event_read(addr, access_cycle, events);
          apb_read(12'h100 + 12'(addr * 64) + 12'h2C, rst_lo);
          apb_read(12'h100 + 12'(addr * 64) + 12'h30, hi);
          mcd_dpi_report(addr, value, errs, drops, events, longint'({hi[15:0], rst_lo}));
        end
        default: fail("unknown operation");
      endcase
    end

    // sample index against the samples the bench saw accepted
    in_enable = 1'b0;
    repeat (8) @(negedge clk);
    interrupt_sweep();
    apb_read(REG_SAMPLE_IDX_LO, value);
    apb_read(REG_SAMPLE_IDX_HI, hi);
    if ({hi[15:0], value} != 48'(mcd_dpi_accepted()))
      fail($sformatf("SAMPLE_IDX %0d, bench accepted %0d", {hi[15:0], value}, mcd_dpi_accepted()));

    mcd_dpi_sched_stats(SCHED_DEPTH, sched_max_occupancy, sched_max_wait);
    if (mcd_dpi_check(msg) == 0) fail(msg);
    $display("TEST PASSED");
    $finish;
  end

  // lane trace of one channel, for locating the first stage that departs from the model
  int trace_ch = -1;
  int trace_fd = 0;
  initial begin
    if ($value$plusargs("trace=%d", trace_ch)) trace_fd = $fopen("trace_dut.txt", "w");
  end

  task automatic trace_item(input string stage, input logic vld, input logic [12:0] hdr,
                            input logic [17:0] i, input logic [17:0] q);
    if (trace_fd != 0 && vld && rst_n && int'(hdr[12:8]) == trace_ch) begin
      $fwrite(trace_fd, "%s %0d %0d %0d %0d\n", stage, hdr[7:0], $signed(i), $signed(q), cycle);
      if (hdr[0] && stage == "car")
        $fwrite(
            trace_fd,
            "ctl %0d %0d %0d %0d\n",
            dut.ctl_mf_gdelay[trace_ch*8+:8],
            $signed(
                dut.ctl_mf_fstep[trace_ch*32+:32]
            ),
            0,
            cycle
        );
    end
  endtask

  for (genvar ln = 0; ln < NUM_LANES; ln++) begin : g_trace
    always @(posedge clk) begin
      if (trace_fd != 0) begin
        trace_item("gain", dut.g_lane[ln].gain_vld, dut.g_lane[ln].gain_hdr, dut.g_lane[ln].gain_i,
                   dut.g_lane[ln].gain_q);
        trace_item("chflt", dut.g_lane[ln].chflt_vld, dut.g_lane[ln].chflt_hdr,
                   dut.g_lane[ln].chflt_i, dut.g_lane[ln].chflt_q);
        trace_item("tim", dut.g_lane[ln].tim_vld, dut.g_lane[ln].tim_hdr, dut.g_lane[ln].tim_i,
                   dut.g_lane[ln].tim_q);
        trace_item("mf", dut.g_lane[ln].mf_vld, dut.g_lane[ln].mf_hdr, dut.g_lane[ln].mf_i,
                   dut.g_lane[ln].mf_q);
        trace_item("eq", dut.g_lane[ln].eq_vld, dut.g_lane[ln].eq_hdr, dut.g_lane[ln].eq_i,
                   dut.g_lane[ln].eq_q);
        trace_item("car", dut.g_lane[ln].car_vld, dut.g_lane[ln].car_hdr, dut.g_lane[ln].car_i,
                   dut.g_lane[ln].car_q);
        trace_item("agc", dut.g_lane[ln].eq_vld, dut.g_lane[ln].eq_hdr, dut.g_lane[ln].eq_mf_i,
                   dut.g_lane[ln].eq_mf_q);
      end
    end
  end

  // items between the scheduler's input and its lane output, per channel
  localparam integer SCHED_DEPTH = NUM_CHANNELS <= 4 ? 8 : NUM_CHANNELS <= 8 ? 16 : 32;
  longint sched_arrival[NUM_CHANNELS][$];
  int sched_max_occupancy = 0;
  longint sched_max_wait = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int n = 0; n < NUM_CHANNELS; n++) sched_arrival[n].delete();
    end else begin
      for (int ln = 0; ln < NUM_LANES; ln++) begin
        if (dut.sched_vld[ln]) begin
          int n;
          longint waited;
          n = int'(dut.sched_hdr[13*ln+8+:5]);
          if (n >= NUM_CHANNELS || sched_arrival[n].size() == 0) begin
            mcd_dpi_fail($sformatf("lane %0d item of channel %0d with no item offered", ln, n));
          end else begin
            // shortest path is 3 cycles, grant 1 cycle after the offer and output 2 after it
            waited = cycle - sched_arrival[n].pop_front() - 3;
            if (waited > sched_max_wait) sched_max_wait = waited;
          end
        end
      end
      for (int n = 0; n < NUM_CHANNELS; n++) begin
        if (dut.ddc_vld[n]) begin
          sched_arrival[n].push_back(cycle);
          if (sched_arrival[n].size() > sched_max_occupancy)
            sched_max_occupancy = sched_arrival[n].size();
        end
      end
    end
  end

  // output handshake
  property p_out_stable;
    @(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
        m_axis_tdata
    ) && $stable(
        m_axis_tdest
    ) && $stable(
        m_axis_tuser
    );
  endproperty
  a_out_stable :
  assert property (p_out_stable)
  else fail("m_axis not held while waiting for tready");

  a_tdest_range :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> 32'(m_axis_tdest) < NUM_CHANNELS)
  else fail("TDEST outside the build");

  // no port takes a transfer from the assertion of rst_n to the synchronized release
  // a synchronizer that powers up asserted resets the flops only at the first
  // edge, so that edge samples power-up values (the negedge check covers it)
  a_reset_ports :
  assert property (@(posedge clk) cycle != 0 && (!rst_n || release_edges < 2) |->
      !s_axis_tready && !pready && !m_axis_tvalid && !pslverr && !irq)
  else fail("port active in reset or in the synchronizer cycles");

  bit prdata_reported = 1'b0;
  a_prdata_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !psel || pwrite |-> prdata == 32'h0)
  else if (!prdata_reported) begin
    prdata_reported = 1'b1;
    mcd_dpi_fail($sformatf("prdata 0x%08x outside a read access (cycle %0d)", prdata, cycle));
  end

  a_slverr_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable)
  else fail("pslverr outside an access phase");

endmodule
