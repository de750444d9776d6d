module mcd_ddc_gain_chk #(
    parameter integer NUM_CHANNELS = 8
) (
    clk,
    rst_n,
    sched_vld,
    sched_hdr,
    gain_vld,
    gain_hdr
);

  `include "mcd_defs.vh"
  `include "mcd_ddc_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic sched_vld;
  input logic [MCD_HDR_W-1:0] sched_hdr;
  input logic gain_vld;
  input logic [MCD_HDR_W-1:0] gain_hdr;

  localparam integer N = NUM_CHANNELS;

  wire [MCD_CH_W-1:0] in_ch = sched_hdr[MCD_HDR_CH_LSB+:MCD_CH_W];
  wire [MCD_EPOCH_W-1:0] in_epoch = sched_hdr[MCD_HDR_EPOCH_LSB+:MCD_EPOCH_W];
  wire in_tok = sched_hdr[MCD_HDR_TOK];

  // active epoch per channel at the gain input
  logic [N-1:0] epoch_known;
  logic [MCD_EPOCH_W-1:0] epoch_act[N];
  logic [MCD_DDC_GAIN_LATENCY-1:0] vld_hist;
  logic [MCD_HDR_W-1:0] hdr_hist[MCD_DDC_GAIN_LATENCY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_known <= '0;
      vld_hist <= '0;
    end else begin
      vld_hist <= {vld_hist[MCD_DDC_GAIN_LATENCY-2:0], sched_vld};
      if (sched_vld && in_tok && in_ch < N) begin
        epoch_known[in_ch] <= 1'b1;
        epoch_act[in_ch]   <= in_epoch;
      end
    end
  end

  always_ff @(posedge clk) begin
    hdr_hist[0] <= sched_hdr;
    for (int k = 1; k < MCD_DDC_GAIN_LATENCY; k++) hdr_hist[k] <= hdr_hist[k-1];
  end

  a_channel_range :
  assert property (@(posedge clk) disable iff (!rst_n) sched_vld |-> in_ch < N);
  a_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_vld && !in_tok && in_ch < N |-> epoch_known[in_ch] && in_epoch == epoch_act[in_ch]);
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    gain_vld == vld_hist[MCD_DDC_GAIN_LATENCY-1]);
  a_header :
  assert property (@(posedge clk) disable iff (!rst_n)
    gain_vld |-> gain_hdr == hdr_hist[MCD_DDC_GAIN_LATENCY-1]);

endmodule

bind mcd_ddc_gain mcd_ddc_gain_chk #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_mcd_ddc_gain_chk (
    .clk(clk),
    .rst_n(rst_n),
    .sched_vld(sched_vld),
    .sched_hdr(sched_hdr),
    .gain_vld(gain_vld),
    .gain_hdr(gain_hdr)
);
