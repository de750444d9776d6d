module mcd_demap_chk #(
    parameter integer NUM_CHANNELS = 8
) (
    clk,
    rst_n,
    car_vld,
    car_hdr,
    demap_sums_we_s4,
    demap_vld,
    demap_hdr,
    demap_llr,
    car_lock,
    car_carlock,
    demap_lock,
    demap_carlock,
    demap_track,
    demap_slip,
    demap_mer_vld,
    demap_mer_ch,
    demap_mer
);

  `include "mcd_defs.vh"
  `include "mcd_demap_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire car_vld;
  input wire [MCD_HDR_W-1:0] car_hdr;
  input wire demap_sums_we_s4;
  input wire demap_vld;
  input wire [MCD_HDR_W-1:0] demap_hdr;
  input wire [MCD_LLR_WORD_W-1:0] demap_llr;
  input wire car_lock;
  input wire car_carlock;
  input wire demap_lock;
  input wire demap_carlock;
  input wire demap_track;
  input wire demap_slip;
  input wire demap_mer_vld;
  input wire [MCD_CH_W-1:0] demap_mer_ch;
  input wire [MCD_MER_W-1:0] demap_mer;

  localparam integer N = NUM_CHANNELS;
  localparam integer CHK_AW = (N > 1) ? $clog2(N) : 1;

  wire [MCD_CH_W-1:0] chk_ch = car_hdr[MCD_HDR_CH_LSB+:MCD_CH_W];
  wire [MCD_EPOCH_W-1:0] chk_epoch = car_hdr[MCD_HDR_EPOCH_LSB+:MCD_EPOCH_W];

  reg [4:0] chk_age;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_age <= 5'd0;
    end else if (chk_age != 5'd31) begin
      chk_age <= chk_age + 5'd1;
    end
  end
  wire chk_warm = chk_age > DEMAP_MER_LATENCY[4:0];

  // cycles since the last item per channel, saturating
  reg [3:0] chk_gap[0:N-1];
  integer n;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (n = 0; n < N; n = n + 1) begin
        chk_gap[n] <= 4'd15;
      end
    end else begin
      for (n = 0; n < N; n = n + 1) begin
        if (car_vld && (32'(chk_ch) == n)) begin
          chk_gap[n] <= 4'd1;
        end else if (chk_gap[n] != 4'd15) begin
          chk_gap[n] <= chk_gap[n] + 4'd1;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) car_vld |-> 32'(chk_ch) < N)
  else $error("mcd_demap: channel out of range");

  // active epoch per channel, latched by tok items
  reg [MCD_EPOCH_W-1:0] chk_act_epoch[0:N-1];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (n = 0; n < N; n = n + 1) begin
        chk_act_epoch[n] <= {MCD_EPOCH_W{1'b0}};
      end
    end else if (car_vld && car_hdr[MCD_HDR_TOK]) begin
      chk_act_epoch[chk_ch[CHK_AW-1:0]] <= chk_epoch;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      car_vld && !car_hdr[MCD_HDR_TOK] |-> chk_epoch == chk_act_epoch[chk_ch[CHK_AW-1:0]])
  else $error("mcd_demap: item epoch differs from the active epoch of its channel");

  assert property (@(posedge clk) disable iff (!rst_n) car_vld |-> car_hdr[MCD_HDR_ONTIME])
  else $error("mcd_demap: item without ontime");

  // the block sums and the scale are written 4 cycles after they are read, and
  // a flushing symbol replaces what it reads
  assert property (@(posedge clk) disable iff (!rst_n)
      car_vld && !car_hdr[MCD_HDR_FLUSH] |-> 32'(chk_gap[chk_ch[CHK_AW-1:0]]) >= MCD_MIN_SPACING)
  else $error("mcd_demap: symbols of one channel closer than the context spacing");

  assert property (@(posedge clk) disable iff (!rst_n) chk_warm |-> demap_sums_we_s4 == $past(
      car_vld, 4
  ))
  else $error("mcd_demap: block sums not written in cycle 4");

  assert property (@(posedge clk) disable iff (!rst_n) chk_warm |-> demap_vld == $past(
      car_vld, DEMAP_LATENCY
  ))
  else $error("mcd_demap: output latency");

  assert property (@(posedge clk) disable iff (!rst_n) demap_vld |-> !$isunknown(
      {demap_hdr, demap_llr, demap_lock, demap_carlock, demap_track, demap_slip}
  ))
  else $error("mcd_demap: unknown output");

  assert property (@(posedge clk) disable iff (!rst_n) demap_mer_vld |-> !$isunknown(
      {demap_mer_ch, demap_mer}
  ))
  else $error("mcd_demap: unknown mer report");

  // both lock flags leave with their own item
  assert property (@(posedge clk) disable iff (!rst_n) chk_warm && demap_vld |->
      demap_lock == $past(
      car_lock, DEMAP_LATENCY
  ) && demap_carlock == $past(
      car_carlock, DEMAP_LATENCY
  ))
  else $error("mcd_demap: lock flags not aligned with the item");

  // llrs stay in -31 to 31
  assert property (@(posedge clk) disable iff (!rst_n)
      demap_vld |-> (demap_llr[5:0] != 6'h20) && (demap_llr[11:6] != 6'h20) && (demap_llr[17:12] != 6'h20))
  else $error("mcd_demap: llr outside the symmetric range");

  // minimum spacing and a completed block reached
  cover property (@(posedge clk) disable iff (!rst_n)
      car_vld && chk_gap[chk_ch[CHK_AW-1:0]] == 4'd8);

  cover property (@(posedge clk) disable iff (!rst_n) demap_mer_vld);

endmodule

bind mcd_demap mcd_demap_chk #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_demap_chk (
    .clk(clk),
    .rst_n(rst_n),
    .car_vld(car_vld),
    .car_hdr(car_hdr),
    .demap_sums_we_s4(demap_sums_we_s4),
    .demap_vld(demap_vld),
    .demap_hdr(demap_hdr),
    .demap_llr(demap_llr),
    .car_lock(car_lock),
    .car_carlock(car_carlock),
    .demap_lock(demap_lock),
    .demap_carlock(demap_carlock),
    .demap_track(demap_track),
    .demap_slip(demap_slip),
    .demap_mer_vld(demap_mer_vld),
    .demap_mer_ch(demap_mer_ch),
    .demap_mer(demap_mer)
);
