module mcd_mf_chk #(
    parameter integer NUM_CHANNELS = 8,
    parameter integer AW = 3,
    parameter integer LANE = 0
) (
    input logic clk,
    input logic rst_n,
    input logic tim_vld,
    input logic [12:0] tim_hdr,
    input logic mf_vld,
    input logic [12:0] mf_hdr,
    input logic load_vld,
    input logic [4:0] load_ch,
    input logic [0:0] load_lane,
    input logic [NUM_CHANNELS-1:0] bank,
    input logic coef_we,
    input logic [AW:0] coef_waddr,
    input logic coef_re,
    input logic [AW:0] coef_raddr,
    input logic line_we,
    input logic [AW-1:0] line_waddr,
    input logic line_re,
    input logic [AW-1:0] line_raddr,
    input logic line_flush
);

  `include "mcd_mf_defs.vh"

  localparam integer N = NUM_CHANNELS;

  logic [4:0] in_ch;
  logic [4:0] out_ch;
  logic [3:0] in_epoch[N];
  logic [3:0] out_epoch[N];
  logic [(2<<AW)-1:0] coef_written;
  logic [N-1:0] line_written;

  assign in_ch  = tim_hdr[12:8];
  assign out_ch = mf_hdr[12:8];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < N; c++) begin
        in_epoch[c]  <= '0;
        out_epoch[c] <= '0;
      end
      coef_written <= '0;
      line_written <= '0;
    end else begin
      if (tim_vld && tim_hdr[0]) in_epoch[in_ch] <= tim_hdr[7:4];
      if (mf_vld && mf_hdr[0]) out_epoch[out_ch] <= mf_hdr[7:4];
      if (coef_we) coef_written[coef_waddr] <= 1'b1;
      if (line_we) line_written[line_waddr] <= 1'b1;
    end
  end

  a_in_channel :
  assert property (@(posedge clk) disable iff (!rst_n) tim_vld |-> in_ch < N);

  a_in_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
      tim_vld && !tim_hdr[0] |-> tim_hdr[7:4] == in_epoch[in_ch]);

  a_out_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
      mf_vld && !mf_hdr[0] |-> mf_hdr[7:4] == out_epoch[out_ch]);

  a_in_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      tim_vld ##1 tim_vld |-> tim_hdr[12:8] != $past(
      tim_hdr[12:8]
  ));

  // every item leaves after a fixed latency with its header
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) tim_vld |-> ##MF_LATENCY mf_vld && mf_hdr == $past(
      tim_hdr, 8
  ));

  a_no_item_gap :
  assert property (@(posedge clk) disable iff (!rst_n) !tim_vld |-> ##MF_LATENCY !mf_vld);

  // ram collisions and reads of words never written
  a_coef_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      coef_we && coef_re |-> coef_waddr != coef_raddr);

  a_line_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_we && line_re |-> line_waddr != line_raddr);

  a_coef_written :
  assert property (@(posedge clk) disable iff (!rst_n) coef_re |-> coef_written[coef_raddr]);

  a_line_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_re && !line_flush |-> line_written[line_raddr]);

  // a load of this lane is written two cycles later, others never
  a_load_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_vld && load_lane == LANE |-> ##2 coef_we && coef_waddr[AW-1:0] == $past(
      load_ch[AW-1:0], 2
  ));

  a_load_other_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(load_vld && load_lane == LANE) |-> ##2 !coef_we);

  // a load lands on the idle bank
  a_load_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      coef_we |-> coef_waddr[AW] != bank[coef_waddr[AW-1:0]]);

endmodule

bind mcd_mf mcd_mf_chk #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .AW(AW),
    .LANE(LANE)
) u_mf_chk (
    .clk(clk),
    .rst_n(rst_n),
    .tim_vld(tim_vld),
    .tim_hdr(tim_hdr),
    .mf_vld(mf_vld),
    .mf_hdr(mf_hdr),
    .load_vld(ctl_mf_load_vld),
    .load_ch(ctl_mf_load_ch),
    .load_lane(ctl_mf_load_lane),
    .bank(mf_bank_q),
    .coef_we(u_coef.we),
    .coef_waddr(u_coef.waddr),
    .coef_re(u_coef.re),
    .coef_raddr(u_coef.raddr),
    .line_we(u_line.we),
    .line_waddr(u_line.waddr),
    .line_re(u_line.re),
    .line_raddr(u_line.raddr),
    .line_flush(mf_hdr_s0[1])
);
