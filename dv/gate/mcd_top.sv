// The netlist's top is renamed mcd_top_netlist when it is copied into the build
// folder, and this module takes its place under the top-level bench.
module mcd_top #(
    parameter integer NUM_CHANNELS = 8,
    parameter integer NUM_LANES = 1
) (
    input wire clk,
    input wire rst_n,

    input  wire        s_axis_tvalid,
    output wire        s_axis_tready,
    input  wire [31:0] s_axis_tdata,
    input  wire [ 0:0] s_axis_tuser,

    output wire        m_axis_tvalid,
    input  wire        m_axis_tready,
    output wire [23:0] m_axis_tdata,
    output wire [ 4:0] m_axis_tdest,
    output wire [ 6:0] m_axis_tuser,

    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [11:0] paddr,
    input  wire [31:0] pwdata,
    input  wire [ 3:0] pstrb,
    input  wire [ 2:0] pprot,
    output wire [31:0] prdata,
    output wire        pready,
    output wire        pslverr,
    output wire        irq
);

  mcd_top_netlist u_netlist (.*);

  // Scheduler ports for the bench's wait monitor. Synthesis keeps them between
  // the unit instances, split into one net a bit, so this part holds for the
  // small build only.
  wire [7:0] ddc_vld = {
    u_netlist.\ddc_vld[7] , u_netlist.\ddc_vld[6] , u_netlist.\ddc_vld[5] ,
    u_netlist.\ddc_vld[4] , u_netlist.\ddc_vld[3] , u_netlist.\ddc_vld[2] ,
    u_netlist.\ddc_vld[1] , u_netlist.\ddc_vld[0]
  };
  wire [0:0] sched_vld = u_netlist.sched_vld;
  wire [12:0] sched_hdr = {
    u_netlist.\sched_hdr[12] , u_netlist.\sched_hdr[11] , u_netlist.\sched_hdr[10] ,
    u_netlist.\sched_hdr[9] , u_netlist.\sched_hdr[8] , u_netlist.\sched_hdr[7] ,
    u_netlist.\sched_hdr[6] , u_netlist.\sched_hdr[5] , u_netlist.\sched_hdr[4] ,
    u_netlist.\sched_hdr[3] , u_netlist.\sched_hdr[2] , u_netlist.\sched_hdr[1] ,
    u_netlist.\sched_hdr[0]
  };

  // The lane trace (+trace) reads nets that synthesis renames or removes, so
  // it is tied off and reads nothing at gate level.
  wire [NUM_CHANNELS*32-1:0] ctl_mf_fstep = '0;
  wire [NUM_CHANNELS*8-1:0] ctl_mf_gdelay = '0;
  for (genvar ln = 0; ln < NUM_LANES; ln++) begin : g_lane
    wire gain_vld = 1'b0, chflt_vld = 1'b0, tim_vld = 1'b0, mf_vld = 1'b0, eq_vld = 1'b0;
    wire car_vld = 1'b0;
    wire [12:0] gain_hdr = '0, chflt_hdr = '0, tim_hdr = '0, mf_hdr = '0, eq_hdr = '0;
    wire [12:0] car_hdr = '0;
    wire [17:0] gain_i = '0, chflt_i = '0, tim_i = '0, mf_i = '0, eq_i = '0, car_i = '0;
    wire [17:0] gain_q = '0, chflt_q = '0, tim_q = '0, mf_q = '0, eq_q = '0, car_q = '0;
    wire [17:0] eq_mf_i = '0, eq_mf_q = '0;
  end

endmodule
