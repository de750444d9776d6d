module mcd_car_est_chk #(
    parameter integer NUM_CHANNELS = 8,
    parameter integer ANG_AW = 5
) (
    clk,
    rst_n,
    hist_re,
    hist_raddr,
    hist_we,
    hist_waddr,
    sum_re,
    sum_raddr,
    sum_we,
    sum_waddr,
    ang_re,
    ang_raddr,
    ang_we,
    ang_waddr
);

  localparam integer AW = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;

  input wire clk;
  input wire rst_n;
  input wire hist_re;
  input wire [AW-1:0] hist_raddr;
  input wire hist_we;
  input wire [AW-1:0] hist_waddr;
  input wire sum_re;
  input wire [AW-1:0] sum_raddr;
  input wire sum_we;
  input wire [AW-1:0] sum_waddr;
  input wire ang_re;
  input wire [ANG_AW-1:0] ang_raddr;
  input wire ang_we;
  input wire [ANG_AW-1:0] ang_waddr;

  // each read-modify-write closes in the cycle after its read, so the next
  // item of the channel, at least 2 cycles later, reads the new word
  assert property (@(posedge clk) disable iff (!rst_n) hist_we == $past(hist_re))
  else $error("mcd_car_est: history write not one cycle after its read");

  assert property (@(posedge clk) disable iff (!rst_n) hist_we |-> hist_waddr == $past(hist_raddr))
  else $error("mcd_car_est: history written to another channel");

  assert property (@(posedge clk) disable iff (!rst_n) sum_we == $past(sum_re))
  else $error("mcd_car_est: sum write not one cycle after its read");

  assert property (@(posedge clk) disable iff (!rst_n) sum_we |-> sum_waddr == $past(sum_raddr))
  else $error("mcd_car_est: sum written to another channel");

  assert property (@(posedge clk) disable iff (!rst_n) !(hist_re && hist_we && hist_raddr == hist_waddr))
  else $error("mcd_car_est: history read meets a write of the same channel");

  assert property (@(posedge clk) disable iff (!rst_n) !(sum_re && sum_we && sum_raddr == sum_waddr))
  else $error("mcd_car_est: sum read meets a write of the same channel");

  // an angle is read two symbols after its write and before the next write of its slot
  assert property (@(posedge clk) disable iff (!rst_n) !(ang_re && ang_we && ang_raddr == ang_waddr))
  else $error("mcd_car_est: angle read meets a write of the same word");

endmodule

bind mcd_car_est mcd_car_est_chk #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .ANG_AW(ANG_AW)
) u_est_chk (
    .clk(clk),
    .rst_n(rst_n),
    .hist_re(est_vld_q[6]),
    .hist_raddr(est_ch_q[6]),
    .hist_we(est_vld_q[7]),
    .hist_waddr(est_ch_q[7]),
    .sum_re(est_vld_q[8]),
    .sum_raddr(est_ch_q[8]),
    .sum_we(est_vld_q[9]),
    .sum_waddr(est_ch_q[9]),
    .ang_re(est_ang_re_s6),
    .ang_raddr(est_ang_raddr_s6),
    .ang_we(est_req_q[17]),
    .ang_waddr({est_slot_q[17], est_ch_q[17]})
);
