`timescale 1ns / 1ps

module tb_reset;

  localparam integer RESET_CYCLES = 8;
  localparam integer RUN_CYCLES = 200;
  localparam [31:0] ID_VALUE = 32'h4D43_4401;

  reg clk = 1'b0;
  reg rst_n = 1'b1;

  reg s_axis_tvalid = 1'b0;
  reg [31:0] s_axis_tdata = 32'h0;
  reg [0:0] s_axis_tuser = 1'b0;
  reg m_axis_tready = 1'b1;
  reg psel = 1'b0;
  reg penable = 1'b0;
  reg pwrite = 1'b0;
  reg [11:0] paddr = 12'h000;
  reg [31:0] pwdata = 32'h0;
  reg [3:0] pstrb = 4'h0;
  reg [2:0] pprot = 3'h0;

  wire s_axis_tready;
  wire m_axis_tvalid;
  wire [23:0] m_axis_tdata;
  wire [4:0] m_axis_tdest;
  wire [6:0] m_axis_tuser;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire irq;

  mcd_top dut (.*);

  always #1.25 clk = ~clk;

  integer cycle = 0;
  integer checked = 0;
  integer errors = 0;
  reg [31:0] id;
  reg id_error;

  always @(posedge clk) cycle <= cycle + 1;

  reg reset_seen = 1'b0;
  always @(negedge rst_n) reset_seen <= 1'b1;

  // control outputs, from the first assertion of rst_n on
  always @(negedge clk) begin
    if (reset_seen) begin
      checked = checked + 1;
      if (^{s_axis_tready, m_axis_tvalid, pready, pslverr, irq} === 1'bx ||
          (m_axis_tvalid === 1'b1 && ^{m_axis_tdest, m_axis_tuser} === 1'bx)) begin
        errors = errors + 1;
        if (errors <= 10)
          $display("cycle %0d rst_n %b: s_axis_tready %b m_axis_tvalid %b pready %b pslverr %b irq %b tdest %b tuser %b",
                   cycle, rst_n, s_axis_tready, m_axis_tvalid, pready, pslverr, irq, m_axis_tdest,
                   m_axis_tuser);
      end
    end
  end

  // pready that never rises
  initial begin
    #(2.5 * (RESET_CYCLES + RUN_CYCLES + 100));
    $display("RESET CHECK FAILED, watchdog expired, pready %b", pready);
    $finish;
  end

  initial begin
    // rst_n falls after time zero, so that the synchronizer flops see an edge
    #0.5 rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 rst_n = 1'b1;

    // one ID read, setup phase once pready is high
    @(negedge clk);
    while (pready !== 1'b1) @(negedge clk);
    psel = 1'b1;
    @(negedge clk);
    penable = 1'b1;
    #0.2;
    while (pready !== 1'b1) begin
      @(negedge clk);
      #0.2;
    end
    id = prdata;
    id_error = pslverr;
    @(posedge clk);
    #0.2;
    psel = 1'b0;
    penable = 1'b0;

    repeat (RUN_CYCLES) @(negedge clk);
    if (id !== ID_VALUE || id_error !== 1'b0) begin
      errors = errors + 1;
      $display("ID read 0x%08x with pslverr %b, expected 0x%08x", id, id_error, ID_VALUE);
    end
    if (checked < RESET_CYCLES + RUN_CYCLES) begin
      errors = errors + 1;
      $display("only %0d cycles checked", checked);
    end
    if (errors == 0) $display("RESET CHECK PASSED, %0d cycles checked", checked);
    else $display("RESET CHECK FAILED, %0d errors in %0d cycles", errors, checked);
    $finish;
  end

endmodule
