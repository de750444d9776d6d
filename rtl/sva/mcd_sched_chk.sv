module mcd_sched_chk #(
    parameter integer NUM_CHANNELS = 8,
    parameter integer NUM_LANES = 1
) (
    input wire clk,
    input wire rst_n,
    input wire [NUM_CHANNELS-1:0] ddc_vld,
    input wire [NUM_CHANNELS*13-1:0] ddc_hdr,
    input wire [NUM_CHANNELS*3-1:0] ctl_hold_w,
    input wire [NUM_LANES-1:0] sched_vld,
    input wire [NUM_LANES*13-1:0] sched_hdr,
    input wire [NUM_CHANNELS-1:0] sched_ovf,
    input wire [NUM_CHANNELS-1:0] sched_push,
    input wire [NUM_CHANNELS-1:0] sched_pop,
    input wire [NUM_CHANNELS-1:0] sched_full,
    input wire [NUM_CHANNELS-1:0] sched_head_vld,
    input wire [NUM_CHANNELS-1:0] sched_head_lane,
    input wire [NUM_CHANNELS-1:0] sched_head_tok,
    input wire [NUM_CHANNELS*8-1:0] sched_head_ts,
    input wire [NUM_CHANNELS*NUM_LANES-1:0] sched_grant,
    input wire [NUM_LANES-1:0] sched_grant_vld,
    input wire [NUM_LANES*5-1:0] sched_grant_ch
);

  `include "mcd_defs.vh"
  `include "mcd_sched_defs.vh"

  localparam integer N = NUM_CHANNELS;
  localparam integer L = NUM_LANES;
  localparam integer TS_W = MCD_SCHED_TS_W;

  // own grant history and w per channel
  reg [6:0] chk_hist[0:N-1];
  reg [2:0] chk_w[0:N-1];
  reg [N-1:0] chk_epoch_seen;
  reg [3:0] chk_epoch[0:N-1];
  reg [MCD_SCHED_AW:0] chk_occ[0:N-1];
  reg [L*5-1:0] chk_ch_s1;
  reg [L*5-1:0] chk_ch_s2;

  integer c;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (c = 0; c < N; c = c + 1) begin
        chk_hist[c]  <= 7'd0;
        chk_w[c]     <= 3'd7;
        chk_epoch[c] <= 4'd0;
        chk_occ[c]   <= 0;
      end
      chk_epoch_seen <= {N{1'b0}};
      chk_ch_s1 <= 0;
      chk_ch_s2 <= 0;
    end else begin
      for (c = 0; c < N; c = c + 1) begin
        chk_hist[c] <= {chk_hist[c][5:0], sched_pop[c]};
        chk_occ[c]  <= chk_occ[c] + sched_push[c] - sched_pop[c];
        if (sched_pop[c] && sched_head_tok[c]) chk_w[c] <= ctl_hold_w[c*3+:3];
        if (sched_push[c] && ddc_hdr[c*13+MCD_HDR_TOK]) begin
          chk_epoch_seen[c] <= 1'b1;
          chk_epoch[c] <= ddc_hdr[c*13+MCD_HDR_EPOCH_LSB+:MCD_EPOCH_W];
        end
      end
      chk_ch_s1 <= sched_grant_ch;
      chk_ch_s2 <= chk_ch_s1;
    end
  end

  // eligibility and the oldest eligible head, one cycle, all channels
  reg [N*L-1:0] chk_elig;
  reg [L-1:0] chk_any;
  reg [L*5-1:0] chk_best;
  reg [TS_W-1:0] diff;
  integer l;
  integer n7;
  integer k;
  always @(*) begin
    chk_any  = {L{1'b0}};
    chk_best = {L * 5{1'b0}};
    for (l = 0; l < L; l = l + 1) begin
      for (c = 0; c < N; c = c + 1) begin
        n7 = 0;
        for (k = 0; k < 7; k = k + 1) n7 = n7 + chk_hist[c][k];
        chk_elig[l*N+c] = sched_head_vld[c] && (sched_head_lane[c] == l) && !chk_hist[c][0] &&
            (n7 < ((chk_w[c] <= 3'd1) ? 1 : chk_w[c]));
        if (chk_elig[l*N+c]) begin
          diff = sched_head_ts[c*TS_W+:TS_W] - sched_head_ts[chk_best[l*5+:5]*TS_W+:TS_W];
          if (!chk_any[l] || diff[TS_W-1]) chk_best[l*5+:5] = c;
          chk_any[l] = 1'b1;
        end
      end
    end
  end

  genvar gc;
  genvar gl;
  generate
    for (gc = 0; gc < N; gc = gc + 1) begin : g_ch
      wire [12:0] hdr = ddc_hdr[gc*13+:13];

      // items enter with their own channel number and the active epoch
      ap_channel :
      assert property (@(posedge clk) disable iff (!rst_n) ddc_vld[gc] |-> hdr[MCD_HDR_CH_LSB+:MCD_CH_W] == gc);
      ap_epoch :
      assert property (@(posedge clk) disable iff (!rst_n)
          ddc_vld[gc] && chk_epoch_seen[gc] && !hdr[MCD_HDR_TOK] |->
          hdr[MCD_HDR_EPOCH_LSB+:MCD_EPOCH_W] == chk_epoch[gc]);

      // buffer bookkeeping
      ap_push :
      assert property (@(posedge clk) disable iff (!rst_n) sched_push[gc] == (ddc_vld[gc] && !sched_full[gc]));
      ap_ovf :
      assert property (@(posedge clk) disable iff (!rst_n) ddc_vld[gc] && sched_full[gc] |=> sched_ovf[gc]);
      ap_ovf_only :
      assert property (@(posedge clk) disable iff (!rst_n) sched_ovf[gc] |-> $past(
          ddc_vld[gc] && sched_full[gc]
      ));
      ap_pop_nonempty :
      assert property (@(posedge clk) disable iff (!rst_n) sched_pop[gc] |-> sched_head_vld[gc]);
      ap_occ :
      assert property (@(posedge clk) disable iff (!rst_n) chk_occ[gc] <= MCD_SCHED_DEPTH);
      ap_head :
      assert property (@(posedge clk) disable iff (!rst_n) sched_head_vld[gc] == (chk_occ[gc] != 0));

      // holdoff rules
      ap_rule1 :
      assert property (@(posedge clk) disable iff (!rst_n) sched_pop[gc] |=> !sched_pop[gc]);
      ap_one_lane :
      assert property (@(posedge clk) disable iff (!rst_n) (L < 2) || !(sched_grant[gc] && sched_grant[(L-1)*N+gc]));
    end

    for (gl = 0; gl < L; gl = gl + 1) begin : g_lane
      ap_granted_eligible :
      assert property (@(posedge clk) disable iff (!rst_n)
          sched_grant_vld[gl] |-> chk_elig[gl*N+sched_grant_ch[gl*5+:5]]);
      ap_work_conserving :
      assert property (@(posedge clk) disable iff (!rst_n) chk_any[gl] |-> sched_grant_vld[gl]);
      ap_oldest :
      assert property (@(posedge clk) disable iff (!rst_n)
          chk_any[gl] |-> sched_grant_ch[gl*5+:5] == chk_best[gl*5+:5]);
      ap_latency :
      assert property (@(posedge clk) disable iff (!rst_n) sched_grant_vld[gl] |-> ##2 sched_vld[gl]);
      ap_out_ch :
      assert property (@(posedge clk) disable iff (!rst_n)
          sched_vld[gl] |-> sched_hdr[gl*13+MCD_HDR_CH_LSB+:MCD_CH_W] == chk_ch_s2[gl*5+:5]);
    end
  endgenerate

endmodule

bind mcd_sched mcd_sched_chk #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .NUM_LANES(NUM_LANES)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ddc_vld(ddc_vld),
    .ddc_hdr(ddc_hdr),
    .ctl_hold_w(ctl_hold_w),
    .sched_vld(sched_vld),
    .sched_hdr(sched_hdr),
    .sched_ovf(sched_ovf),
    .sched_push(sched_push),
    .sched_pop(sched_pop),
    .sched_full(sched_full),
    .sched_head_vld(sched_head_vld),
    .sched_head_lane(sched_head_lane),
    .sched_head_tok(sched_head_tok),
    .sched_head_ts(sched_head_ts),
    .sched_grant(sched_grant),
    .sched_grant_vld(sched_grant_vld),
    .sched_grant_ch(sched_grant_ch)
);
