module mcd_in_chk (
    clk,
    rst_n,
    s_axis_tvalid,
    s_axis_tready,
    in_vld,
    in_idx,
    in_ovr,
    in_ic_done
);

  `include "mcd_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic s_axis_tvalid;
  input logic s_axis_tready;
  input logic in_vld;
  input logic [MCD_IDX_W-1:0] in_idx;
  input logic in_ovr;
  input logic in_ic_done;

  logic [MCD_IN_LATENCY-1:0] accept_hist;
  logic [MCD_IDX_W-1:0] idx_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_hist <= '0;
      idx_next <= '0;
    end else begin
      accept_hist <= {accept_hist[MCD_IN_LATENCY-2:0], s_axis_tvalid & s_axis_tready};
      if (in_vld) idx_next <= in_idx + 1'b1;
    end
  end

  // A reset synchronizer that powers up asserted gives rst_n no falling edge,
  // so in simulation the flops keep their power-up values up to the first
  // clock edge, where silicon holds them in reset. The check starts at the
  // first falling edge or clock edge of reset.
  logic reset_seen = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n && reset_seen |-> !s_axis_tready);
  a_ready_late :
  assert property (@(posedge clk) rst_n && !$past(rst_n) |-> !s_axis_tready);
  a_ready_high :
  assert property (@(posedge clk) rst_n && $past(rst_n) |-> s_axis_tready);
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) in_vld == accept_hist[MCD_IN_LATENCY-1]);
  a_index :
  assert property (@(posedge clk) disable iff (!rst_n) in_vld |-> in_idx == idx_next);
  a_ovr_with_sample :
  assert property (@(posedge clk) disable iff (!rst_n) in_ovr |-> in_vld);
  a_done_with_sample :
  assert property (@(posedge clk) disable iff (!rst_n) in_ic_done |-> in_vld);

endmodule

bind mcd_in mcd_in_chk u_mcd_in_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .in_vld(in_vld),
    .in_idx(in_idx),
    .in_ovr(in_ovr),
    .in_ic_done(in_ic_done)
);
