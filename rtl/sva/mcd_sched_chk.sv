module mcd_sched_chk #(
    parameter integer NUM_CHANNELS = 8,
    parameter integer NUM_LANES = 1,
    parameter integer DEPTH = 8,
    parameter integer AW = 3
) (
    clk,
    rst_n,
    ddc_vld,
    ddc_hdr,
    ddc_i,
    ddc_q,
    ctl_hold_w,
    sched_vld,
    sched_hdr,
    sched_i,
    sched_q,
    sched_ovf,
    sched_push,
    sched_pop,
    sched_full,
    sched_head_vld,
    sched_head_lane,
    sched_head_ts,
    sched_grant,
    sched_grant_vld,
    sched_grant_ch,
    sched_ts_now,
    sched_rd_ptr,
    sched_wr_ptr,
    sched_hist,
    sched_w_act,
    sched_ent_ts
);

  `include "mcd_defs.vh"
  `include "mcd_sched_defs.vh"
  `include "mcd_sched_depth.vh"

  input wire clk;
  input wire rst_n;
  input wire [NUM_CHANNELS-1:0] ddc_vld;
  input wire [NUM_CHANNELS*MCD_HDR_W-1:0] ddc_hdr;
  input wire [NUM_CHANNELS*MCD_SW-1:0] ddc_i;
  input wire [NUM_CHANNELS*MCD_SW-1:0] ddc_q;
  input wire [NUM_CHANNELS*MCD_HOLD_W-1:0] ctl_hold_w;
  input wire [NUM_LANES-1:0] sched_vld;
  input wire [NUM_LANES*MCD_HDR_W-1:0] sched_hdr;
  input wire [NUM_LANES*MCD_SW-1:0] sched_i;
  input wire [NUM_LANES*MCD_SW-1:0] sched_q;
  input wire [NUM_CHANNELS-1:0] sched_ovf;
  input wire [NUM_CHANNELS-1:0] sched_push;
  input wire [NUM_CHANNELS-1:0] sched_pop;
  input wire [NUM_CHANNELS-1:0] sched_full;
  input wire [NUM_CHANNELS-1:0] sched_head_vld;
  input wire [NUM_CHANNELS-1:0] sched_head_lane;
  input wire [NUM_CHANNELS*MCD_SCHED_TS_W-1:0] sched_head_ts;
  input wire [NUM_CHANNELS*NUM_LANES-1:0] sched_grant;
  input wire [NUM_LANES-1:0] sched_grant_vld;
  input wire [NUM_LANES*MCD_CH_W-1:0] sched_grant_ch;
  input wire [MCD_SCHED_TS_W-1:0] sched_ts_now;
  input wire [AW-1:0] sched_rd_ptr[0:NUM_CHANNELS-1];
  input wire [AW-1:0] sched_wr_ptr[0:NUM_CHANNELS-1];
  input wire [MCD_SCHED_HIST-1:0] sched_hist[0:NUM_CHANNELS-1];
  input wire [MCD_HOLD_W-1:0] sched_w_act[0:NUM_CHANNELS-1];
  input wire [MCD_SCHED_TS_W-1:0] sched_ent_ts[0:NUM_CHANNELS*DEPTH-1];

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
  reg [N-1:0] chk_head_tok;
  reg [N-1:0] chk_dropping;
  reg [N-1:0] chk_dropped_tok;
  wire [N-1:0] chk_drop = ddc_vld & ~sched_push;

  integer c;
  integer l;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (c = 0; c < N; c = c + 1) begin
        chk_hist[c]  <= 7'd0;
        chk_w[c]     <= 3'd7;
        chk_epoch[c] <= 4'd0;
        chk_occ[c]   <= 0;
      end
      chk_epoch_seen <= {N{1'b0}};
      chk_dropping <= {N{1'b0}};
      chk_dropped_tok <= {N{1'b0}};
      chk_ch_s1 <= 0;
      chk_ch_s2 <= 0;
    end else begin
      for (c = 0; c < N; c = c + 1) begin
        chk_hist[c] <= {chk_hist[c][5:0], sched_pop[c]};
        chk_occ[c]  <= chk_occ[c] + sched_push[c] - sched_pop[c];
        if (sched_pop[c] && chk_head_tok[c]) chk_w[c] <= ctl_hold_w[c*3+:3];
        if (ddc_vld[c] && ddc_hdr[c*13+MCD_HDR_TOK]) begin
          chk_epoch_seen[c] <= 1'b1;
          chk_epoch[c] <= ddc_hdr[c*13+MCD_HDR_EPOCH_LSB+:MCD_EPOCH_W];
        end
        if (chk_drop[c]) begin
          chk_dropping[c] <= 1'b1;
          chk_dropped_tok[c] <= chk_dropped_tok[c] | ddc_hdr[c*13+MCD_HDR_TOK];
        end else if (sched_push[c]) begin
          chk_dropping[c] <= 1'b0;
          chk_dropped_tok[c] <= 1'b0;
        end
      end
      chk_ch_s1 <= sched_grant_ch;
      chk_ch_s2 <= chk_ch_s1;
    end
  end

  // shadow of every buffer, the lane outputs and their history per channel
  localparam integer PAY_W = 8 + 2 * MCD_SW;
  localparam integer ELIG_BOUND = (N - 1) * DEPTH;
  localparam integer ELIG_W = $clog2(ELIG_BOUND + 2);
  reg [PAY_W-1:0] chk_pay[0:2*N*DEPTH-1];
  reg [AW:0] chk_pay_wr[0:N-1];
  reg [AW:0] chk_pay_rd[0:N-1];
  reg [AW:0] chk_pay_pop[0:N-1];
  reg [AW+1:0] chk_pend[0:N-1];
  reg [N-1:0] chk_out_seen;
  reg [MCD_EPOCH_W-1:0] chk_out_epoch[0:N-1];
  reg [6:0] chk_out_hist[0:N-1];
  reg [2:0] chk_out_w[0:N-1];
  reg [N*3-1:0] chk_hold_w_s1;
  reg [N*3-1:0] chk_hold_w_s2;
  reg [N-1:0] chk_out_hit;
  reg [N-1:0] chk_out_tok;
  reg [N*L-1:0] chk_out_lane;
  reg [N-1:0] chk_elig_any;
  reg [ELIG_W-1:0] chk_elig_wait[0:N-1];
  reg [MCD_CH_W-1:0] out_ch;

  always @(*) begin
    chk_out_hit  = {N{1'b0}};
    chk_out_tok  = {N{1'b0}};
    chk_out_lane = {N * L{1'b0}};
    for (l = 0; l < L; l = l + 1) begin
      out_ch = sched_hdr[l*13+MCD_HDR_CH_LSB+:MCD_CH_W];
      if (sched_vld[l] && out_ch < N) begin
        chk_out_hit[out_ch] = 1'b1;
        chk_out_tok[out_ch] = sched_hdr[l*13+MCD_HDR_TOK];
        chk_out_lane[out_ch*L+l] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    for (c = 0; c < N; c = c + 1) begin
      if (sched_push[c]) begin
        chk_pay[2*c*DEPTH+chk_pay_wr[c]] <= {
          ddc_hdr[c*13+1+:7],
          ddc_hdr[c*13+MCD_HDR_TOK] | chk_dropped_tok[c],
          ddc_i[c*MCD_SW+:MCD_SW],
          ddc_q[c*MCD_SW+:MCD_SW]
        };
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (c = 0; c < N; c = c + 1) begin
        chk_pay_wr[c] <= 0;
        chk_pay_rd[c] <= 0;
        chk_pay_pop[c] <= 0;
        chk_pend[c] <= 0;
        chk_out_epoch[c] <= 0;
        chk_out_hist[c] <= 7'd0;
        chk_out_w[c] <= 3'd7;
        chk_elig_wait[c] <= {ELIG_W{1'b0}};
      end
      chk_out_seen  <= {N{1'b0}};
      chk_hold_w_s1 <= 0;
      chk_hold_w_s2 <= 0;
    end else begin
      chk_hold_w_s1 <= ctl_hold_w;
      chk_hold_w_s2 <= chk_hold_w_s1;
      for (c = 0; c < N; c = c + 1) begin
        chk_pay_wr[c] <= chk_pay_wr[c] + sched_push[c];
        chk_pay_rd[c] <= chk_pay_rd[c] + chk_out_hit[c];
        chk_pay_pop[c] <= chk_pay_pop[c] + sched_pop[c];
        chk_pend[c] <= chk_pend[c] + sched_push[c] - chk_out_hit[c];
        chk_out_hist[c] <= {chk_out_hist[c][5:0], chk_out_hit[c]};
        if (chk_out_hit[c]) begin
          chk_out_seen[c]  <= 1'b1;
          chk_out_epoch[c] <= out_epoch(c);
        end
        if (chk_out_hit[c] && chk_out_tok[c]) chk_out_w[c] <= chk_hold_w_s2[c*3+:3];
        if (!chk_elig_any[c] || sched_pop[c]) begin
          chk_elig_wait[c] <= {ELIG_W{1'b0}};
        end else begin
          chk_elig_wait[c] <= chk_elig_wait[c] + 1'b1;
        end
      end
    end
  end

  // tok flag of every head, from the shadow
  reg [PAY_W-1:0] head_pay;
  integer h;
  always @(*) begin
    for (h = 0; h < N; h = h + 1) begin
      head_pay = chk_pay[2*h*DEPTH+chk_pay_pop[h]];
      chk_head_tok[h] = head_pay[PAY_W-8+MCD_HDR_TOK];
    end
  end

  // fields of the lane output that carries channel ch
  function [PAY_W-1:0] out_pay;
    input integer ch;
    integer m;
    begin
      out_pay = {PAY_W{1'b0}};
      for (m = 0; m < L; m = m + 1) begin
        if (chk_out_lane[ch*L+m]) begin
          out_pay = {sched_hdr[m*13+:8], sched_i[m*MCD_SW+:MCD_SW], sched_q[m*MCD_SW+:MCD_SW]};
        end
      end
    end
  endfunction

  function [MCD_EPOCH_W-1:0] out_epoch;
    input integer ch;
    reg [PAY_W-1:0] pay;
    begin
      pay = out_pay(ch);
      out_epoch = pay[PAY_W-8+MCD_HDR_EPOCH_LSB+:MCD_EPOCH_W];
    end
  endfunction

  function [2:0] count7;
    input [6:0] bits;
    integer m;
    begin
      count7 = 3'd0;
      for (m = 0; m < 7; m = m + 1) count7 = count7 + bits[m];
    end
  endfunction

  // eligibility and the oldest eligible head, one cycle, all channels
  reg [N*L-1:0] chk_elig;
  reg [L-1:0] chk_any;
  reg [L*5-1:0] chk_best;
  reg [TS_W-1:0] diff;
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

  always @(*) begin
    for (c = 0; c < N; c = c + 1) begin
      chk_elig_any[c] = 1'b0;
      for (l = 0; l < L; l = l + 1) chk_elig_any[c] = chk_elig_any[c] || chk_elig[l*N+c];
    end
  end

  genvar gc;
  genvar gl;
  generate
    for (gc = 0; gc < N; gc = gc + 1) begin : g_ch
      wire [12:0] hdr = ddc_hdr[gc*13+:13];

      // items enter with their own channel number and the epoch of the last token offered
      ap_channel :
      assert property (@(posedge clk) disable iff (!rst_n) ddc_vld[gc] |-> hdr[MCD_HDR_CH_LSB+:MCD_CH_W] == gc);
      ap_epoch :
      assert property (@(posedge clk) disable iff (!rst_n)
          ddc_vld[gc] && chk_epoch_seen[gc] && !hdr[MCD_HDR_TOK] |->
          hdr[MCD_HDR_EPOCH_LSB+:MCD_EPOCH_W] == chk_epoch[gc]);

      // buffer bookkeeping, with every offer after a drop dropped up to a restart item
      ap_push :
      assert property (@(posedge clk) disable iff (!rst_n)
          sched_push[gc] == (ddc_vld[gc] && !sched_full[gc] && (!chk_dropping[gc] || hdr[MCD_HDR_RESTART])));
      ap_ovf :
      assert property (@(posedge clk) disable iff (!rst_n) chk_drop[gc] |=> sched_ovf[gc]);
      ap_ovf_only :
      assert property (@(posedge clk) disable iff (!rst_n) sched_ovf[gc] |-> $past(chk_drop[gc]));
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

    for (gc = 0; gc < N; gc = gc + 1) begin : g_out
      wire [PAY_W-1:0] pay = out_pay(gc);
      wire [AW:0] occ = chk_occ[gc];
      reg [DEPTH-1:0] age_ok;
      reg [7:0] age_prev;
      reg [7:0] age_now;
      reg [AW-1:0] idx;
      integer e;

      // entries arrive in increasing time, none in the current cycle
      always @(*) begin
        age_prev = 8'd0;
        for (e = DEPTH - 1; e >= 0; e = e - 1) begin
          idx = sched_rd_ptr[gc] + e[AW-1:0];
          age_now = sched_ts_now - sched_ent_ts[gc*DEPTH+idx];
          age_ok[e] = (e >= occ) || ((age_now != 8'd0) && (age_now > age_prev));
          if (e < occ) age_prev = age_now;
        end
      end

      // every accepted item once and in order, with the epoch of its token
      ap_out_once :
      assert property (@(posedge clk) disable iff (!rst_n) chk_out_hit[gc] |-> chk_pend[gc] != 0);
      ap_out_order :
      assert property (@(posedge clk) disable iff (!rst_n)
          chk_out_hit[gc] |-> pay == chk_pay[2*gc*DEPTH+chk_pay_rd[gc]]);
      ap_out_epoch :
      assert property (@(posedge clk) disable iff (!rst_n)
          chk_out_hit[gc] && chk_out_seen[gc] && !chk_out_tok[gc] |->
          out_epoch(
          gc
      ) == chk_out_epoch[gc]);

      // holdoff at the lane input, against the w of the last token out
      ap_out_rule1 :
      assert property (@(posedge clk) disable iff (!rst_n) chk_out_hit[gc] |-> !chk_out_hist[gc][0]);
      ap_out_rule2 :
      assert property (@(posedge clk) disable iff (!rst_n) chk_out_hit[gc] |-> count7(
          chk_out_hist[gc]
      ) < ((chk_out_w[gc] <= 3'd1) ? 3'd1 : chk_out_w[gc]));

      // an eligible channel is granted within the bound
      ap_elig_wait :
      assert property (@(posedge clk) disable iff (!rst_n) chk_elig_wait[gc] <= ELIG_BOUND);

      // invariants of the proofs that hold at every size
      ap_ptr :
      assert property (@(posedge clk) disable iff (!rst_n) sched_wr_ptr[gc] == sched_rd_ptr[gc] + occ[AW-1:0]);
      ap_hist :
      assert property (@(posedge clk) disable iff (!rst_n) sched_hist[gc] == chk_hist[gc]);
      ap_w :
      assert property (@(posedge clk) disable iff (!rst_n) sched_w_act[gc] == chk_w[gc]);
      ap_age :
      assert property (@(posedge clk) disable iff (!rst_n) &age_ok);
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

  // design review cases
  generate
    for (genvar cl = 0; cl < NUM_LANES; cl = cl + 1) begin : g_cover
      wire [4:0] grant_ch = sched_grant_ch[cl*5+:5];
      c_period_two :
      cover property (@(posedge clk) disable iff (!rst_n) sched_grant_vld[cl] && $past(
          sched_grant_vld[cl], 2
      ) && $past(
          grant_ch, 2
      ) == grant_ch && !($past(
          sched_grant_vld[cl]
      ) && $past(
          grant_ch
      ) == grant_ch));
    end
  endgenerate

endmodule

bind mcd_sched mcd_sched_chk #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .NUM_LANES(NUM_LANES),
    .DEPTH(D),
    .AW(AW)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ddc_vld(ddc_vld),
    .ddc_hdr(ddc_hdr),
    .ddc_i(ddc_i),
    .ddc_q(ddc_q),
    .ctl_hold_w(ctl_hold_w),
    .sched_vld(sched_vld),
    .sched_hdr(sched_hdr),
    .sched_i(sched_i),
    .sched_q(sched_q),
    .sched_ovf(sched_ovf),
    .sched_push(sched_push),
    .sched_pop(sched_pop),
    .sched_full(sched_full),
    .sched_head_vld(sched_head_vld),
    .sched_head_lane(sched_head_lane),
    .sched_head_ts(sched_head_ts),
    .sched_grant(sched_grant),
    .sched_grant_vld(sched_grant_vld),
    .sched_grant_ch(sched_grant_ch),
    .sched_ts_now(sched_ts_now),
    .sched_rd_ptr(sched_rd_ptr),
    .sched_wr_ptr(sched_wr_ptr),
    .sched_hist(sched_hist),
    .sched_w_act(sched_w_act),
    .sched_ent_ts(sched_ent_ts)
);
