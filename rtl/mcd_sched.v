module mcd_sched #(
    parameter integer NUM_CHANNELS = 8,
    parameter integer NUM_LANES = 1
) (
    clk,
    rst_n,
    ddc_vld,
    ddc_hdr,
    ddc_i,
    ddc_q,
    ctl_lane,
    ctl_hold_w,
    sched_vld,
    sched_hdr,
    sched_i,
    sched_q,
    sched_ovf
);

  `include "mcd_defs.vh"
  `include "mcd_sched_defs.vh"
  `include "mcd_sched_depth.vh"

  input wire clk;
  input wire rst_n;

  // tuner items
  input wire [NUM_CHANNELS-1:0] ddc_vld;
  input wire [NUM_CHANNELS*MCD_HDR_W-1:0] ddc_hdr;
  input wire [NUM_CHANNELS*MCD_SW-1:0] ddc_i;
  input wire [NUM_CHANNELS*MCD_SW-1:0] ddc_q;

  // committed configuration
  input wire [NUM_CHANNELS-1:0] ctl_lane;
  input wire [NUM_CHANNELS*MCD_HOLD_W-1:0] ctl_hold_w;

  // lane items
  output reg [NUM_LANES-1:0] sched_vld;
  output reg [NUM_LANES*MCD_HDR_W-1:0] sched_hdr;
  output reg [NUM_LANES*MCD_SW-1:0] sched_i;
  output reg [NUM_LANES*MCD_SW-1:0] sched_q;
  output reg [NUM_CHANNELS-1:0] sched_ovf;

  localparam integer N = NUM_CHANNELS;
  localparam integer L = NUM_LANES;
  localparam integer D = MCD_SCHED_DEPTH;
  localparam integer AW = MCD_SCHED_AW;
  localparam integer TS_W = MCD_SCHED_TS_W;
  localparam integer PAY_W = MCD_SCHED_PAY_W;
  localparam integer HIST = MCD_SCHED_HIST;
  localparam integer CNT_W = AW + 1;
  localparam [MCD_HOLD_W-1:0] W_MAX = {MCD_HOLD_W{1'b1}};
  localparam [MCD_HOLD_W-1:0] W_MIN = 1;
  localparam [CNT_W-1:0] FULL = D[CNT_W-1:0];

  // arrival time counter
  reg [TS_W-1:0] sched_ts_now;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_ts_now <= {TS_W{1'b0}};
    end else begin
      sched_ts_now <= sched_ts_now + 1'b1;
    end
  end

  // buffer state per channel
  reg [CNT_W-1:0] sched_cnt[0:N-1];
  reg [AW-1:0] sched_rd_ptr[0:N-1];
  reg [AW-1:0] sched_wr_ptr[0:N-1];
  reg [N-1:0] sched_lane_latch;
  reg [N-1:0] sched_dropping;
  reg [N-1:0] sched_dropped_tok;
  reg [MCD_HOLD_W-1:0] sched_w_q[0:N-1];
  reg [N*MCD_HOLD_W-1:0] sched_hold_w_s1;
  reg [HIST-1:0] sched_hist[0:N-1];

  // w in force, with the token granted in the previous cycle already applied
  wire [MCD_HOLD_W-1:0] sched_w_act[0:N-1];
  wire [N-1:0] sched_tok_s1;

  // entry fields the arbiter reads, in registers
  reg [TS_W-1:0] sched_ent_ts[0:N*D-1];
  reg sched_ent_lane[0:N*D-1];

  wire [N-1:0] sched_push;
  wire [N-1:0] sched_full;
  wire [N-1:0] sched_drop;
  wire [N-1:0] sched_tok_in;
  wire [N-1:0] sched_pop;
  wire [N-1:0] sched_push_lane;
  wire [N*L-1:0] sched_grant;
  wire [L-1:0] sched_grant_vld;
  wire [L*MCD_CH_W-1:0] sched_grant_ch;
  wire [N*PAY_W-1:0] sched_rdata;

  // head view for the arbiters
  wire [N-1:0] sched_head_vld;
  wire [N-1:0] sched_head_lane;
  wire [N*TS_W-1:0] sched_head_ts;
  wire [N-1:0] sched_hold_now;
  wire [N-1:0] sched_hold_ahead;
  wire [N-1:0] sched_last_grant;

  genvar ch;
  genvar ln;
  generate
    for (ch = 0; ch < N; ch = ch + 1) begin : g_ch
      wire [MCD_HDR_W-1:0] hdr = ddc_hdr[ch*MCD_HDR_W+:MCD_HDR_W];
      wire tok = hdr[MCD_HDR_TOK];
      wire restart = hdr[MCD_HDR_RESTART];
      wire [MCD_SCHED_HDR_KEEP-1:0] keep_hdr;
      wire new_lane = (L > 1) ? ctl_lane[ch] : 1'b0;
      wire [MCD_HOLD_W-1:0] w_raw = sched_w_act[ch];
      wire [MCD_HOLD_W-1:0] w_eff = (w_raw == {MCD_HOLD_W{1'b0}}) ? W_MIN : w_raw;
      wire [HIST-1:0] hist = sched_hist[ch];
      wire [MCD_SCHED_HIST_CNT_W-1:0] grants_7;
      wire [MCD_SCHED_HIST_CNT_W-1:0] grants_5;
      wire [D*TS_W-1:0] ent_ts_flat;
      wire [D-1:0] ent_lane_flat;
      wire [L-1:0] pop_lane;
      genvar e;

      assign grants_5 = {2'b00, hist[0]} + {2'b00, hist[1]} + {2'b00, hist[2]} + {2'b00, hist[3]} +
          {2'b00, hist[4]};
      assign grants_7 = grants_5 + {2'b00, hist[5]} + {2'b00, hist[6]};

      // after a drop every offer up to the channel's next restart item is
      // dropped too, and that item takes the tok of a dropped token item, so a
      // lane never sees a gap in a channel's samples without a flush behind it
      assign sched_full[ch] = (sched_cnt[ch] == FULL);
      assign sched_drop[ch] = ddc_vld[ch] && (sched_full[ch] || (sched_dropping[ch] && !restart));
      assign sched_push[ch] = ddc_vld[ch] && !sched_drop[ch];
      assign sched_tok_in[ch] = tok || sched_dropped_tok[ch];
      assign sched_push_lane[ch] = sched_tok_in[ch] ? new_lane : sched_lane_latch[ch];
      assign keep_hdr = hdr[MCD_SCHED_HDR_KEEP-1:0] |
          ({{(MCD_SCHED_HDR_KEEP - 1) {1'b0}}, sched_dropped_tok[ch]} << MCD_HDR_TOK);

      for (e = 0; e < D; e = e + 1) begin : g_ent
        assign ent_ts_flat[e*TS_W+:TS_W] = sched_ent_ts[ch*D+e];
        assign ent_lane_flat[e] = sched_ent_lane[ch*D+e];
      end

      assign sched_head_vld[ch] = (sched_cnt[ch] != {CNT_W{1'b0}});
      assign sched_head_ts[ch*TS_W+:TS_W] = ent_ts_flat[sched_rd_ptr[ch]*TS_W+:TS_W];
      assign sched_head_lane[ch] = (L > 1) ? ent_lane_flat[sched_rd_ptr[ch]] : 1'b0;

      // the tok flag of a granted entry is taken from the payload read, one
      // cycle after the grant, and w is bypassed in that cycle
      assign sched_tok_s1[ch] = hist[0] && sched_rdata[ch*PAY_W+PAY_W-MCD_SCHED_HDR_KEEP+MCD_HDR_TOK];
      assign sched_w_act[ch] = sched_tok_s1[ch] ? sched_hold_w_s1[ch*MCD_HOLD_W+:MCD_HOLD_W] :
          sched_w_q[ch];

      // holdoff rule 2 now and for the decision two cycles ahead
      assign sched_last_grant[ch] = hist[0];
      assign sched_hold_now[ch] = (grants_7 >= w_eff);
      assign sched_hold_ahead[ch] = (grants_5 >= w_eff);

      for (e = 0; e < L; e = e + 1) begin : g_pop
        assign pop_lane[e] = sched_grant[e*N+ch];
      end
      assign sched_pop[ch] = |pop_lane;

      always @(posedge clk) begin
        if (sched_push[ch]) begin
          sched_ent_ts[ch*D+{{(32-AW) {1'b0}}, sched_wr_ptr[ch]}]   <= sched_ts_now;
          sched_ent_lane[ch*D+{{(32-AW) {1'b0}}, sched_wr_ptr[ch]}] <= sched_push_lane[ch];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sched_cnt[ch] <= {CNT_W{1'b0}};
          sched_rd_ptr[ch] <= {AW{1'b0}};
          sched_wr_ptr[ch] <= {AW{1'b0}};
          sched_lane_latch[ch] <= 1'b0;
          sched_dropping[ch] <= 1'b0;
          sched_dropped_tok[ch] <= 1'b0;
          sched_w_q[ch] <= W_MAX;
          sched_hold_w_s1[ch*MCD_HOLD_W+:MCD_HOLD_W] <= W_MAX;
          sched_hist[ch] <= {HIST{1'b0}};
          sched_ovf[ch] <= 1'b0;
        end else begin
          sched_cnt[ch] <= sched_cnt[ch] + {{AW{1'b0}}, sched_push[ch]} - {{AW{1'b0}}, sched_pop[ch]};
          sched_hist[ch] <= {hist[HIST-2:0], sched_pop[ch]};
          sched_ovf[ch] <= sched_drop[ch];
          sched_hold_w_s1[ch*MCD_HOLD_W+:MCD_HOLD_W] <= ctl_hold_w[ch*MCD_HOLD_W+:MCD_HOLD_W];
          if (sched_push[ch]) begin
            sched_wr_ptr[ch] <= sched_wr_ptr[ch] + 1'b1;
          end
          if (sched_push[ch] && sched_tok_in[ch]) begin
            sched_lane_latch[ch] <= new_lane;
          end
          if (sched_drop[ch]) begin
            sched_dropping[ch] <= 1'b1;
            sched_dropped_tok[ch] <= sched_tok_in[ch];
          end else if (sched_push[ch]) begin
            sched_dropping[ch] <= 1'b0;
            sched_dropped_tok[ch] <= 1'b0;
          end
          if (sched_pop[ch]) begin
            sched_rd_ptr[ch] <= sched_rd_ptr[ch] + 1'b1;
          end
          if (sched_tok_s1[ch]) begin
            sched_w_q[ch] <= sched_hold_w_s1[ch*MCD_HOLD_W+:MCD_HOLD_W];
          end
        end
      end

      // payload store, never read and written at one address in one cycle
      mcd_ram_1r1w #(
          .DW(PAY_W),
          .DEPTH(D)
      ) u_pay (
          .clk(clk),
          .we(sched_push[ch]),
          .waddr(sched_wr_ptr[ch]),
          .wdata({keep_hdr, ddc_i[ch*MCD_SW+:MCD_SW], ddc_q[ch*MCD_SW+:MCD_SW]}),
          .re(sched_pop[ch]),
          .raddr(sched_rd_ptr[ch]),
          .rdata(sched_rdata[ch*PAY_W+:PAY_W])
      );
    end

    for (ln = 0; ln < L; ln = ln + 1) begin : g_lane
      wire [N-1:0] head_here = sched_head_vld & ((ln == 0) ? ~sched_head_lane : sched_head_lane);
      reg rd_vld_s1;
      reg [MCD_CH_W-1:0] rd_ch_s1;
      wire [PAY_W-1:0] rd_data_s1 = sched_rdata[rd_ch_s1*PAY_W+:PAY_W];

      mcd_sched_arb #(
          .NUM_CHANNELS(N),
          .TS_W(TS_W),
          .CH_W(MCD_CH_W)
      ) u_arb (
          .clk(clk),
          .rst_n(rst_n),
          .arb_head_vld(head_here),
          .arb_head_ts(sched_head_ts),
          .arb_last_grant(sched_last_grant),
          .arb_hold_now(sched_hold_now),
          .arb_hold_ahead(sched_hold_ahead),
          .arb_ts_now(sched_ts_now),
          .arb_grant_vld(sched_grant_vld[ln]),
          .arb_grant_ch(sched_grant_ch[ln*MCD_CH_W+:MCD_CH_W]),
          .arb_grant(sched_grant[ln*N+:N])
      );

      // read in the grant cycle, select, register
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rd_vld_s1 <= 1'b0;
          rd_ch_s1 <= {MCD_CH_W{1'b0}};
          sched_vld[ln] <= 1'b0;
          sched_hdr[ln*MCD_HDR_W+:MCD_HDR_W] <= {MCD_HDR_W{1'b0}};
          sched_i[ln*MCD_SW+:MCD_SW] <= {MCD_SW{1'b0}};
          sched_q[ln*MCD_SW+:MCD_SW] <= {MCD_SW{1'b0}};
        end else begin
          rd_vld_s1 <= sched_grant_vld[ln];
          rd_ch_s1 <= sched_grant_ch[ln*MCD_CH_W+:MCD_CH_W];
          sched_vld[ln] <= rd_vld_s1;
          if (rd_vld_s1) begin
            sched_hdr[ln*MCD_HDR_W+:MCD_HDR_W] <= {
              rd_ch_s1, rd_data_s1[PAY_W-1-:MCD_SCHED_HDR_KEEP]
            };
            sched_i[ln*MCD_SW+:MCD_SW] <= rd_data_s1[MCD_SW+:MCD_SW];
            sched_q[ln*MCD_SW+:MCD_SW] <= rd_data_s1[0+:MCD_SW];
          end
        end
      end
    end
  endgenerate

endmodule
