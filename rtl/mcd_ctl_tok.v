module mcd_ctl_tok #(
    parameter integer NUM_CHANNELS = 8,
    parameter integer NUM_LANES = 1
) (
    clk,
    rst_n,
    in_vld,
    in_idx,
    adm_start,
    adm_cls_vld,
    adm_cls_ch,
    adm_cls_off,
    adm_cls_lane,
    adm_cls_hitless,
    adm_cls_hold,
    ctl_mf_gdelay,
    ctl_tok_stb,
    ctl_tok_flush,
    ctl_tok_restart,
    ctl_tok_epoch,
    ctl_gate,
    ctl_lane,
    ctl_hold_w,
    ctl_out_drop,
    sched_ovf,
    out_drop,
    out_half,
    demap_vld,
    demap_hdr,
    tok_busy,
    tok_epoch_evt,
    tok_sts_epoch,
    tok_enabled,
    tok_gated,
    tok_cmt_idx,
    tok_rst_idx
);

  `include "mcd_defs.vh"
  `include "mcd_ctl_defs.vh"

  input wire clk;
  input wire rst_n;

  // delivered samples
  input wire in_vld;
  input wire [MCD_IDX_W-1:0] in_idx;

  // admission
  input wire [NUM_CHANNELS-1:0] adm_start;
  input wire adm_cls_vld;
  input wire [MCD_CH_W-1:0] adm_cls_ch;
  input wire adm_cls_off;
  input wire adm_cls_lane;
  input wire adm_cls_hitless;
  input wire [MCD_HOLD_W-1:0] adm_cls_hold;
  input wire [NUM_CHANNELS*MCD_GDELAY_W-1:0] ctl_mf_gdelay;

  // tokens and gates
  output wire [NUM_CHANNELS-1:0] ctl_tok_stb;
  output wire [NUM_CHANNELS-1:0] ctl_tok_flush;
  output wire [NUM_CHANNELS-1:0] ctl_tok_restart;
  output wire [NUM_CHANNELS*MCD_EPOCH_W-1:0] ctl_tok_epoch;
  output wire [NUM_CHANNELS-1:0] ctl_gate;
  output wire [NUM_CHANNELS-1:0] ctl_lane;
  output wire [NUM_CHANNELS*MCD_HOLD_W-1:0] ctl_hold_w;
  output wire [NUM_CHANNELS-1:0] ctl_out_drop;

  // flow control
  input wire [NUM_CHANNELS-1:0] sched_ovf;
  input wire [NUM_CHANNELS-1:0] out_drop;
  input wire [NUM_CHANNELS-1:0] out_half;

  // demapper outputs
  input wire [NUM_LANES-1:0] demap_vld;
  input wire [NUM_LANES*MCD_HDR_W-1:0] demap_hdr;

  // status
  output wire [NUM_CHANNELS-1:0] tok_busy;
  output wire [NUM_CHANNELS-1:0] tok_epoch_evt;
  output wire [NUM_CHANNELS*MCD_EPOCH_W-1:0] tok_sts_epoch;
  output wire [NUM_CHANNELS-1:0] tok_enabled;
  output wire [NUM_CHANNELS-1:0] tok_gated;
  output wire [NUM_CHANNELS*MCD_IDX_W-1:0] tok_cmt_idx;
  output wire [NUM_CHANNELS*MCD_IDX_W-1:0] tok_rst_idx;

  localparam integer N = NUM_CHANNELS;
  localparam integer L = NUM_LANES;
  localparam [MCD_CTL_DLY_W-1:0] ARM_DELAY = MCD_CTL_ARM_DELAY[MCD_CTL_DLY_W-1:0];
  localparam [MCD_CTL_CNT_W-1:0] RST_DELAY = MCD_CTL_ARM_DELAY[MCD_CTL_CNT_W-1:0];
  localparam [MCD_CTL_CNT_W-1:0] MOVE_LAST = MCD_CTL_MOVE_SAMPLES[MCD_CTL_CNT_W-1:0];

  genvar ch;
  generate
    for (ch = 0; ch < N; ch = ch + 1) begin : g_ch

      // latest demapper item of this channel, the higher lane wins
      reg item_vld;
      reg item_restart;
      reg [MCD_EPOCH_W-1:0] item_epoch;
      integer ln;
      always @(*) begin
        item_vld = 1'b0;
        item_restart = 1'b0;
        item_epoch = {MCD_EPOCH_W{1'b0}};
        for (ln = 0; ln < L; ln = ln + 1) begin
          if (demap_vld[ln] && demap_hdr[ln*MCD_HDR_W+MCD_HDR_CH_LSB+:MCD_CH_W] == ch) begin
            item_vld = 1'b1;
            item_restart = demap_hdr[ln*MCD_HDR_W+MCD_HDR_RESTART];
            item_epoch = demap_hdr[ln*MCD_HDR_W+MCD_HDR_EPOCH_LSB+:MCD_EPOCH_W];
          end
        end
      end

      reg [MCD_CTL_ST_W-1:0] st_q;
      reg pend_q;
      reg pend_off_q;
      reg pend_lane_q;
      reg pend_hitless_q;
      reg [MCD_HOLD_W-1:0] hold_q;
      reg [MCD_CTL_DLY_W-1:0] dly_q;
      reg [MCD_CTL_CNT_W-1:0] cnt_q;
      reg fly_q;
      reg fly_hitless_q;
      reg gd_run_q;
      reg [MCD_CTL_GD_W-1:0] gd_cnt_q;
      reg rst_fly_q;
      reg dropping_q;
      reg [MCD_EPOCH_W-1:0] cmt_epoch_q;
      reg [MCD_EPOCH_W-1:0] sts_epoch_q;
      reg lane_q;
      reg enabled_q;
      reg [MCD_IDX_W-1:0] cmt_idx_q;
      reg [MCD_IDX_W-1:0] rst_idx_q;
      reg out_drop_q;
      reg epoch_evt_q;

      // commit and restart points
      wire st_off = (st_q == MCD_CTL_ST_OFF);
      wire st_run = (st_q == MCD_CTL_ST_RUN);
      wire st_move = (st_q == MCD_CTL_ST_MOVE);
      wire st_drop = (st_q == MCD_CTL_ST_DROP);
      wire st_wait = (st_q == MCD_CTL_ST_WAIT);
      wire armed = pend_q && (dly_q == {MCD_CTL_DLY_W{1'b0}});
      wire lane_change = (pend_lane_q != lane_q);

      wire run_point = st_run & armed & in_vld;
      wire run_off = run_point & pend_off_q;
      wire run_move = run_point & ~pend_off_q & lane_change;
      wire run_tok = run_point & ~pend_off_q & ~lane_change;
      wire off_point = st_off & armed & in_vld;
      wire off_off = off_point & pend_off_q;
      wire off_tok = off_point & ~pend_off_q;
      wire move_end = st_move & in_vld & (cnt_q == MOVE_LAST);
      wire wait_point = st_wait & in_vld & (cnt_q == {MCD_CTL_CNT_W{1'b0}}) & (~pend_q | armed);
      wire wait_off = wait_point & pend_q & pend_off_q;
      wire wait_move = wait_point & pend_q & ~pend_off_q & lane_change;
      wire wait_rst = wait_point & ~wait_off & ~wait_move;

      wire stb = run_tok | off_tok | move_end | wait_rst;
      wire stb_restart = wait_rst | dropping_q;
      wire stb_flush = ~run_tok | ~pend_hitless_q | dropping_q;
      wire to_off = run_off | off_off | wait_off;
      wire to_move = run_move | wait_move;

      // completion at the demapper
      wire done_tok = fly_q & item_vld & (item_epoch == cmt_epoch_q);
      // a hitless commit stays busy until mcd_mf has added the step, G items
      // after the token there, which is done by the item H = G / 2 + 2 after it
      /* verilator lint_off UNUSEDSIGNAL */
      wire [MCD_CTL_GD_W:0] gd_items2 = {1'b0, ctl_mf_gdelay[ch*8+:8]} + 9'd4;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [MCD_CTL_GD_W-1:0] gd_items = gd_items2[MCD_CTL_GD_W:1];
      wire gd_start = done_tok & fly_hitless_q;
      wire gd_step = gd_run_q & item_vld & ~done_tok;
      wire gd_done = gd_step & (gd_cnt_q == {{(MCD_CTL_GD_W - 1) {1'b0}}, 1'b1});
      wire cls_hit = adm_cls_vld && (adm_cls_ch == ch);

      // gate events that end a running state
      wire stays_run = st_run & ~run_off & ~run_move;
      wire ovf_run = stays_run & sched_ovf[ch];
      wire drop_run = stays_run & ~sched_ovf[ch] & out_drop[ch] & ~rst_fly_q;
      wire drop_any = (out_drop[ch] & ~rst_fly_q & ~(stb & stb_restart)) | sched_ovf[ch];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          st_q <= MCD_CTL_ST_OFF;
          pend_q <= 1'b0;
          pend_off_q <= 1'b0;
          pend_lane_q <= 1'b0;
          pend_hitless_q <= 1'b0;
          hold_q <= MCD_CTL_HOLD_RESET[MCD_HOLD_W-1:0];
          dly_q <= {MCD_CTL_DLY_W{1'b0}};
          cnt_q <= {MCD_CTL_CNT_W{1'b0}};
          fly_q <= 1'b0;
          fly_hitless_q <= 1'b0;
          gd_run_q <= 1'b0;
          gd_cnt_q <= {MCD_CTL_GD_W{1'b0}};
          rst_fly_q <= 1'b0;
          dropping_q <= 1'b0;
          cmt_epoch_q <= {MCD_EPOCH_W{1'b0}};
          sts_epoch_q <= {MCD_EPOCH_W{1'b0}};
          lane_q <= 1'b0;
          enabled_q <= 1'b0;
          cmt_idx_q <= {MCD_IDX_W{1'b0}};
          rst_idx_q <= {MCD_IDX_W{1'b0}};
          out_drop_q <= 1'b0;
          epoch_evt_q <= 1'b0;
        end else begin
          // commit delay from the request, the strobe also waits for the classification
          if (adm_start[ch]) begin
            dly_q <= ARM_DELAY;
          end else if (dly_q != {MCD_CTL_DLY_W{1'b0}}) begin
            dly_q <= dly_q - 1'b1;
          end

          // classified commit
          if (cls_hit) begin
            pend_q <= 1'b1;
            pend_off_q <= adm_cls_off;
            pend_lane_q <= adm_cls_lane;
            pend_hitless_q <= adm_cls_hitless;
            hold_q <= adm_cls_hold;
            cmt_epoch_q <= cmt_epoch_q + 1'b1;
          end

          // state
          epoch_evt_q <= 1'b0;
          out_drop_q  <= 1'b0;
          if (to_off) begin
            st_q <= MCD_CTL_ST_OFF;
            enabled_q <= 1'b0;
            pend_q <= 1'b0;
            sts_epoch_q <= cmt_epoch_q;
            epoch_evt_q <= 1'b1;
            cmt_idx_q <= in_idx;
            if (wait_off) begin
              rst_idx_q <= in_idx;
            end
          end else if (to_move) begin
            st_q  <= MCD_CTL_ST_MOVE;
            cnt_q <= {{(MCD_CTL_CNT_W - 1) {1'b0}}, 1'b1};
          end else if (st_move && in_vld && !move_end) begin
            cnt_q <= cnt_q + 1'b1;
          end else if (ovf_run) begin
            st_q  <= MCD_CTL_ST_WAIT;
            cnt_q <= RST_DELAY;
          end else if (drop_run) begin
            st_q <= MCD_CTL_ST_DROP;
          end else if (st_drop && out_half[ch]) begin
            st_q  <= MCD_CTL_ST_WAIT;
            cnt_q <= RST_DELAY;
          end else if (st_wait && cnt_q != {MCD_CTL_CNT_W{1'b0}}) begin
            cnt_q <= cnt_q - 1'b1;
          end

          if (off_tok || move_end || wait_rst) begin
            st_q <= MCD_CTL_ST_RUN;
          end
          if (off_tok || move_end) begin
            lane_q <= pend_lane_q;
          end
          if (off_tok) begin
            enabled_q <= 1'b1;
          end

          // token placed
          if (stb) begin
            if (run_tok || off_tok || move_end || pend_q || fly_q) begin
              cmt_idx_q <= in_idx;
              fly_q <= 1'b1;
            end
            fly_hitless_q <= run_tok & pend_hitless_q & ~dropping_q;
            if (!cls_hit) begin
              pend_q <= 1'b0;
            end
            if (stb_restart) begin
              rst_idx_q  <= in_idx;
              rst_fly_q  <= 1'b1;
              dropping_q <= 1'b0;
            end
          end

          // completion
          if (done_tok && !stb) begin
            fly_q <= 1'b0;
          end
          if (done_tok) begin
            sts_epoch_q <= cmt_epoch_q;
            epoch_evt_q <= 1'b1;
          end
          if (gd_start) begin
            gd_run_q <= 1'b1;
            gd_cnt_q <= gd_items;
          end else if (gd_done || (stb && stb_restart)) begin
            gd_run_q <= 1'b0;
          end else if (gd_step) begin
            gd_cnt_q <= gd_cnt_q - 1'b1;
          end
          if (rst_fly_q && item_vld && item_restart) begin
            rst_fly_q <= 1'b0;
          end

          // drops and overflows
          if (drop_any) begin
            dropping_q <= 1'b1;
          end
          if (sched_ovf[ch]) begin
            out_drop_q <= 1'b1;
          end
        end
      end

      assign ctl_tok_stb[ch] = stb;
      assign ctl_tok_flush[ch] = stb_flush;
      assign ctl_tok_restart[ch] = stb_restart;
      assign ctl_tok_epoch[ch*MCD_EPOCH_W+:MCD_EPOCH_W] = cmt_epoch_q;
      // the commit-point sample of a lane move or MODE.OFF is gated too
      assign ctl_gate[ch] = ~st_run | run_off | run_move;
      assign ctl_lane[ch] = lane_q;
      assign ctl_hold_w[ch*MCD_HOLD_W+:MCD_HOLD_W] = hold_q;
      assign ctl_out_drop[ch] = out_drop_q;
      assign tok_busy[ch] = pend_q | fly_q | gd_run_q;
      assign tok_epoch_evt[ch] = epoch_evt_q;
      assign tok_sts_epoch[ch*MCD_EPOCH_W+:MCD_EPOCH_W] = sts_epoch_q;
      assign tok_enabled[ch] = enabled_q;
      assign tok_gated[ch] = st_move | st_drop | st_wait;
      assign tok_cmt_idx[ch*MCD_IDX_W+:MCD_IDX_W] = cmt_idx_q;
      assign tok_rst_idx[ch*MCD_IDX_W+:MCD_IDX_W] = rst_idx_q;
    end
  endgenerate

endmodule
