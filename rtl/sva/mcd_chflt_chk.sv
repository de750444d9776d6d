module mcd_chflt_chk #(
    parameter integer NUM_CHANNELS = 8,
    parameter integer NUM_RAMS = 5,
    parameter integer AW = 3
) (
    clk,
    rst_n,
    gain_vld,
    gain_hdr,
    chflt_vld,
    chflt_hdr,
    ram_we,
    ram_waddr,
    ram_re,
    ram_raddr,
    ram_flush
);

  `include "mcd_defs.vh"
  `include "mcd_chflt_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic gain_vld;
  input logic [MCD_HDR_W-1:0] gain_hdr;
  input logic chflt_vld;
  input logic [MCD_HDR_W-1:0] chflt_hdr;
  input logic [NUM_RAMS-1:0] ram_we;
  input logic [NUM_RAMS*AW-1:0] ram_waddr;
  input logic [NUM_RAMS-1:0] ram_re;
  input logic [NUM_RAMS*AW-1:0] ram_raddr;
  input logic [NUM_RAMS-1:0] ram_flush;

  localparam integer N = NUM_CHANNELS;

  logic [4:0] in_ch;
  logic [4:0] out_ch;
  logic [3:0] in_epoch[N];
  logic [3:0] out_epoch[N];
  logic [N-1:0] written[NUM_RAMS];

  assign in_ch  = gain_hdr[12:8];
  assign out_ch = chflt_hdr[12:8];

  // active epochs on both sides and words written since reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < N; c++) begin
        in_epoch[c]  <= '0;
        out_epoch[c] <= '0;
      end
      for (int r = 0; r < NUM_RAMS; r++) written[r] <= '0;
    end else begin
      if (gain_vld && gain_hdr[0]) in_epoch[in_ch] <= gain_hdr[7:4];
      if (chflt_vld && chflt_hdr[0]) out_epoch[out_ch] <= chflt_hdr[7:4];
      for (int r = 0; r < NUM_RAMS; r++) begin
        if (ram_we[r]) written[r][ram_waddr[r*AW+:AW]] <= 1'b1;
      end
    end
  end

  a_in_channel :
  assert property (@(posedge clk) disable iff (!rst_n) gain_vld |-> in_ch < N);

  a_in_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
      gain_vld && !gain_hdr[0] |-> gain_hdr[7:4] == in_epoch[in_ch]);

  a_out_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
      chflt_vld && !chflt_hdr[0] |-> chflt_hdr[7:4] == out_epoch[out_ch]);

  a_in_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      gain_vld ##1 gain_vld |-> gain_hdr[12:8] != $past(
      gain_hdr[12:8]
  ));

  a_out_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      chflt_vld ##1 chflt_vld |-> chflt_hdr[12:8] != $past(
      chflt_hdr[12:8]
  ));

  // a flushing item is never absorbed, so it always leaves with its flags
  a_flush_out :
  assert property (@(posedge clk) disable iff (!rst_n)
      gain_vld && gain_hdr[1] |-> ##CHFLT_LATENCY chflt_vld && chflt_hdr[1]);

  genvar r;
  generate
    for (r = 0; r < NUM_RAMS; r++) begin : g_ram
      a_no_collision :
      assert property (@(posedge clk) disable iff (!rst_n)
          ram_we[r] && ram_re[r] |-> ram_waddr[r*AW+:AW] != ram_raddr[r*AW+:AW]);

      a_read_written :
      assert property (@(posedge clk) disable iff (!rst_n)
          ram_re[r] && !ram_flush[r] |-> written[r][ram_raddr[r*AW+:AW]]);
    end
  endgenerate

  // design review cases
  c_all_stages :
  cover property (@(posedge clk) disable iff (!rst_n) &ram_we);

endmodule

bind mcd_chflt mcd_chflt_chk #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .NUM_RAMS(5),
    .AW(AW)
) u_chflt_chk (
    .clk(clk),
    .rst_n(rst_n),
    .gain_vld(gain_vld),
    .gain_hdr(gain_hdr),
    .chflt_vld(chflt_vld),
    .chflt_hdr(chflt_hdr),
    .ram_we({
      u_aa.u_line.we,
      g_hb[3].u_hb.u_line.we,
      g_hb[2].u_hb.u_line.we,
      g_hb[1].u_hb.u_line.we,
      g_hb[0].u_hb.u_line.we
    }),
    .ram_waddr({
      u_aa.u_line.waddr,
      g_hb[3].u_hb.u_line.waddr,
      g_hb[2].u_hb.u_line.waddr,
      g_hb[1].u_hb.u_line.waddr,
      g_hb[0].u_hb.u_line.waddr
    }),
    .ram_re({
      u_aa.u_line.re,
      g_hb[3].u_hb.u_line.re,
      g_hb[2].u_hb.u_line.re,
      g_hb[1].u_hb.u_line.re,
      g_hb[0].u_hb.u_line.re
    }),
    .ram_raddr({
      u_aa.u_line.raddr,
      g_hb[3].u_hb.u_line.raddr,
      g_hb[2].u_hb.u_line.raddr,
      g_hb[1].u_hb.u_line.raddr,
      g_hb[0].u_hb.u_line.raddr
    }),
    .ram_flush({
      u_aa.aa_in_hdr[1],
      g_hb[3].u_hb.hb_in_hdr[1],
      g_hb[2].u_hb.hb_in_hdr[1],
      g_hb[1].u_hb.hb_in_hdr[1],
      g_hb[0].u_hb.hb_in_hdr[1]
    })
);
