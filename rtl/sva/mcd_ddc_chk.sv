module mcd_ddc_chk #(
    parameter integer CH = 0
) (
    clk,
    rst_n,
    in_vld,
    ctl_tok_stb,
    ctl_tok_flush,
    ctl_tok_restart,
    ctl_cic_r,
    ddc_take,
    ddc_dec,
    ddc_r_q,
    ddc_dphase_q,
    ddc_vld,
    ddc_hdr
);

  `include "mcd_defs.vh"
  `include "mcd_ddc_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic in_vld;
  input logic ctl_tok_stb;
  input logic ctl_tok_flush;
  input logic ctl_tok_restart;
  input logic [MCD_CIC_R_W-1:0] ctl_cic_r;
  input logic ddc_take;
  input logic ddc_dec;
  input logic [MCD_CIC_R_W-1:0] ddc_r_q;
  input logic [MCD_CIC_R_W-1:0] ddc_dphase_q;
  input logic ddc_vld;
  input logic [MCD_HDR_W-1:0] ddc_hdr;

  wire hdr_tok = ddc_hdr[MCD_HDR_TOK];
  wire hdr_flush = ddc_hdr[MCD_HDR_FLUSH];
  wire hdr_restart = ddc_hdr[MCD_HDR_RESTART];
  wire [MCD_EPOCH_W-1:0] hdr_epoch = ddc_hdr[MCD_HDR_EPOCH_LSB+:MCD_EPOCH_W];

  // decimation samples in flight
  logic [MCD_DDC_LATENCY-1:0] dec_hist;
  logic epoch_known;
  logic [MCD_EPOCH_W-1:0] epoch_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_hist <= '0;
      epoch_known <= 1'b0;
      epoch_last <= '0;
    end else begin
      dec_hist <= {dec_hist[MCD_DDC_LATENCY-2:0], ddc_take & ddc_dec};
      if (ddc_vld) begin
        epoch_known <= 1'b1;
        epoch_last  <= hdr_epoch;
      end
    end
  end

  // token inputs
  a_tok_with_sample :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_tok_stb |-> in_vld);
  a_restart_flushes :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_tok_stb && ctl_tok_restart |-> ctl_tok_flush);
  a_ratio_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctl_tok_stb |-> ctl_cic_r >= MCD_CIC_R_MIN && ctl_cic_r <= MCD_CIC_R_MAX);
  a_hitless_keeps_ratio :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctl_tok_stb && !ctl_tok_flush |-> ctl_cic_r == ddc_r_q);

  // decimation state
  a_dphase_range :
  assert property (@(posedge clk) disable iff (!rst_n) ddc_dphase_q < ddc_r_q);

  // output items
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) ddc_vld == dec_hist[MCD_DDC_LATENCY-1]);
  a_channel :
  assert property (@(posedge clk) disable iff (!rst_n)
    ddc_vld |-> ddc_hdr[MCD_HDR_CH_LSB+:MCD_CH_W] == CH[MCD_CH_W-1:0]);
  a_ontime_clear :
  assert property (@(posedge clk) disable iff (!rst_n) ddc_vld |-> !ddc_hdr[MCD_HDR_ONTIME]);
  a_restart_item_flushes :
  assert property (@(posedge clk) disable iff (!rst_n) ddc_vld && hdr_restart |-> hdr_flush);
  a_flush_item_is_token_or_restart :
  assert property (@(posedge clk) disable iff (!rst_n) ddc_vld && hdr_flush |-> hdr_tok || hdr_restart);
  a_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
    ddc_vld && !hdr_tok && epoch_known |-> hdr_epoch == epoch_last);

endmodule

bind mcd_ddc mcd_ddc_chk #(
    .CH(CH)
) u_mcd_ddc_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_vld(in_vld),
    .ctl_tok_stb(ctl_tok_stb),
    .ctl_tok_flush(ctl_tok_flush),
    .ctl_tok_restart(ctl_tok_restart),
    .ctl_cic_r(ctl_cic_r),
    .ddc_take(ddc_take),
    .ddc_dec(ddc_dec),
    .ddc_r_q(ddc_r_q),
    .ddc_dphase_q(ddc_dphase_q),
    .ddc_vld(ddc_vld),
    .ddc_hdr(ddc_hdr)
);
