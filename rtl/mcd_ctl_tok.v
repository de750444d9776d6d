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
  localparam integer EXTRA_X2 = 2 * MCD_CTL_HITLESS_EXTRA;
  localparam [MCD_CTL_GD_W:0] EXTRA_ITEMS_X2 = EXTRA_X2[MCD_CTL_GD_W:0];

  genvar ch;
  generate
    for (ch = 0; ch < N; ch = ch + 1) begin : g_ch

      // latest demapper item of this channel, the higher lane wins
      reg tok_item_vld;
      reg tok_item_restart;
      reg [MCD_EPOCH_W-1:0] tok_item_epoch;
      integer ln;
      always @(*) begin
        tok_item_vld = 1'b0;
        tok_item_restart = 1'b0;
        tok_item_epoch = {MCD_EPOCH_W{1'b0}};
        for (ln = 0; ln < L; ln = ln + 1) begin
          if (demap_vld[ln] && demap_hdr[ln*MCD_HDR_W+MCD_HDR_CH_LSB+:MCD_CH_W] == ch) begin
            tok_item_vld = 1'b1;
            tok_item_restart = demap_hdr[ln*MCD_HDR_W+MCD_HDR_RESTART];
            tok_item_epoch = demap_hdr[ln*MCD_HDR_W+MCD_HDR_EPOCH_LSB+:MCD_EPOCH_W];
          end
        end
      end

      reg [MCD_CTL_ST_W-1:0] tok_state_q;
      reg tok_pending_q;
      reg tok_pending_off_q;
      reg tok_pending_lane_q;
      reg tok_pending_hitless_q;
      reg [MCD_HOLD_W-1:0] tok_hold_q;
      reg [MCD_CTL_DLY_W-1:0] tok_delay_q;
      reg [MCD_CTL_CNT_W-1:0] tok_count_q;
      reg tok_in_flight_q;
      reg tok_in_flight_hitless_q;
      reg tok_gdelay_run_q;
      reg [MCD_CTL_GD_W-1:0] tok_gdelay_count_q;
      reg tok_restart_in_flight_q;
      reg tok_dropping_q;
      reg [MCD_EPOCH_W-1:0] tok_cmt_epoch_q;
      reg [MCD_EPOCH_W-1:0] tok_sts_epoch_q;
      reg tok_lane_q;
      reg tok_enabled_q;
      reg [MCD_IDX_W-1:0] tok_cmt_idx_q;
      reg [MCD_IDX_W-1:0] tok_rst_idx_q;
      reg tok_out_drop_q;
      reg tok_epoch_evt_q;

      // commit and restart points
      wire tok_state_off = (tok_state_q == MCD_CTL_ST_OFF);
      wire tok_state_run = (tok_state_q == MCD_CTL_ST_RUN);
      wire tok_state_move = (tok_state_q == MCD_CTL_ST_MOVE);
      wire tok_state_drop = (tok_state_q == MCD_CTL_ST_DROP);
      wire tok_state_wait = (tok_state_q == MCD_CTL_ST_WAIT);
      wire tok_armed = tok_pending_q && (tok_delay_q == {MCD_CTL_DLY_W{1'b0}});
      wire tok_lane_change = (tok_pending_lane_q != tok_lane_q);

      wire tok_run_point = tok_state_run & tok_armed & in_vld;
      wire tok_run_off = tok_run_point & tok_pending_off_q;
      wire tok_run_move = tok_run_point & ~tok_pending_off_q & tok_lane_change;
      wire tok_run_token = tok_run_point & ~tok_pending_off_q & ~tok_lane_change;
      wire tok_off_point = tok_state_off & tok_armed & in_vld;
      wire tok_off_off = tok_off_point & tok_pending_off_q;
      wire tok_off_token = tok_off_point & ~tok_pending_off_q;
      wire tok_move_end = tok_state_move & in_vld & (tok_count_q == MOVE_LAST);
      wire tok_wait_point = tok_state_wait & in_vld & (tok_count_q == {MCD_CTL_CNT_W{1'b0}}) &
          (~tok_pending_q | tok_armed);
      wire tok_wait_off = tok_wait_point & tok_pending_q & tok_pending_off_q;
      wire tok_wait_move = tok_wait_point & tok_pending_q & ~tok_pending_off_q & tok_lane_change;
      wire tok_wait_restart = tok_wait_point & ~tok_wait_off & ~tok_wait_move;

      wire tok_strobe = tok_run_token | tok_off_token | tok_move_end | tok_wait_restart;
      wire tok_strobe_restart = tok_wait_restart | tok_dropping_q;
      wire tok_strobe_flush = ~tok_run_token | ~tok_pending_hitless_q | tok_dropping_q;
      wire tok_to_off = tok_run_off | tok_off_off | tok_wait_off;
      wire tok_to_move = tok_run_move | tok_wait_move;

      // completion at the demapper
      wire tok_token_done = tok_in_flight_q & tok_item_vld & (tok_item_epoch == tok_cmt_epoch_q);
      // a hitless commit stays busy until mcd_mf has added the step, G items
      // after the token there, which is done by the item H = G / 2 + 2 after it
      /* verilator lint_off UNUSEDSIGNAL */
      wire [MCD_CTL_GD_W:0] tok_gdelay_items_x2 =
          {1'b0, ctl_mf_gdelay[ch*MCD_GDELAY_W+:MCD_GDELAY_W]} + EXTRA_ITEMS_X2;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [MCD_CTL_GD_W-1:0] tok_gdelay_items = tok_gdelay_items_x2[MCD_CTL_GD_W:1];
      wire tok_gdelay_start = tok_token_done & tok_in_flight_hitless_q;
      wire tok_gdelay_step = tok_gdelay_run_q & tok_item_vld & ~tok_token_done;
      wire tok_gdelay_done = tok_gdelay_step &
          (tok_gdelay_count_q == {{(MCD_CTL_GD_W - 1) {1'b0}}, 1'b1});
      wire tok_cls_hit = adm_cls_vld && (adm_cls_ch == ch);

      // gate events that end a running state
      wire tok_stays_run = tok_state_run & ~tok_run_off & ~tok_run_move;
      wire tok_overflow_run = tok_stays_run & sched_ovf[ch];
      wire tok_drop_run = tok_stays_run & ~sched_ovf[ch] & out_drop[ch] & ~tok_restart_in_flight_q;
      wire tok_drop_any =
          (out_drop[ch] & ~tok_restart_in_flight_q & ~(tok_strobe & tok_strobe_restart)) |
          sched_ovf[ch];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tok_state_q <= MCD_CTL_ST_OFF;
          tok_pending_q <= 1'b0;
          tok_pending_off_q <= 1'b0;
          tok_pending_lane_q <= 1'b0;
          tok_pending_hitless_q <= 1'b0;
          tok_hold_q <= MCD_CTL_HOLD_RESET[MCD_HOLD_W-1:0];
          tok_delay_q <= {MCD_CTL_DLY_W{1'b0}};
          tok_count_q <= {MCD_CTL_CNT_W{1'b0}};
          tok_in_flight_q <= 1'b0;
          tok_in_flight_hitless_q <= 1'b0;
          tok_gdelay_run_q <= 1'b0;
          tok_gdelay_count_q <= {MCD_CTL_GD_W{1'b0}};
          tok_restart_in_flight_q <= 1'b0;
          tok_dropping_q <= 1'b0;
          tok_cmt_epoch_q <= {MCD_EPOCH_W{1'b0}};
          tok_sts_epoch_q <= {MCD_EPOCH_W{1'b0}};
          tok_lane_q <= 1'b0;
          tok_enabled_q <= 1'b0;
          tok_cmt_idx_q <= {MCD_IDX_W{1'b0}};
          tok_rst_idx_q <= {MCD_IDX_W{1'b0}};
          tok_out_drop_q <= 1'b0;
          tok_epoch_evt_q <= 1'b0;
        end else begin
          // commit delay from the request, the strobe also waits for the classification
          if (adm_start[ch]) begin
            tok_delay_q <= ARM_DELAY;
          end else if (tok_delay_q != {MCD_CTL_DLY_W{1'b0}}) begin
            tok_delay_q <= tok_delay_q - 1'b1;
          end

          // classified commit
          if (tok_cls_hit) begin
            tok_pending_q <= 1'b1;
            tok_pending_off_q <= adm_cls_off;
            tok_pending_lane_q <= adm_cls_lane;
            tok_pending_hitless_q <= adm_cls_hitless;
            tok_hold_q <= adm_cls_hold;
            tok_cmt_epoch_q <= tok_cmt_epoch_q + 1'b1;
          end

          // state
          tok_epoch_evt_q <= 1'b0;
          tok_out_drop_q  <= 1'b0;
          if (tok_to_off) begin
            tok_state_q <= MCD_CTL_ST_OFF;
            tok_enabled_q <= 1'b0;
            tok_pending_q <= 1'b0;
            tok_sts_epoch_q <= tok_cmt_epoch_q;
            tok_epoch_evt_q <= 1'b1;
            tok_cmt_idx_q <= in_idx;
            if (tok_wait_off) begin
              tok_rst_idx_q <= in_idx;
            end
          end else if (tok_to_move) begin
            tok_state_q <= MCD_CTL_ST_MOVE;
            tok_count_q <= {{(MCD_CTL_CNT_W - 1) {1'b0}}, 1'b1};
          end else if (tok_state_move && in_vld && !tok_move_end) begin
            tok_count_q <= tok_count_q + 1'b1;
          end else if (tok_overflow_run) begin
            tok_state_q <= MCD_CTL_ST_WAIT;
            tok_count_q <= RST_DELAY;
          end else if (tok_drop_run) begin
            tok_state_q <= MCD_CTL_ST_DROP;
          end else if (tok_state_drop && out_half[ch]) begin
            tok_state_q <= MCD_CTL_ST_WAIT;
            tok_count_q <= RST_DELAY;
          end else if (tok_state_wait && tok_count_q != {MCD_CTL_CNT_W{1'b0}}) begin
            tok_count_q <= tok_count_q - 1'b1;
          end

          if (tok_off_token || tok_move_end || tok_wait_restart) begin
            tok_state_q <= MCD_CTL_ST_RUN;
          end
          if (tok_off_token || tok_move_end) begin
            tok_lane_q <= tok_pending_lane_q;
          end
          if (tok_off_token) begin
            tok_enabled_q <= 1'b1;
          end

          // token placed
          if (tok_strobe) begin
            if (tok_run_token || tok_off_token || tok_move_end || tok_pending_q ||
                tok_in_flight_q) begin
              tok_cmt_idx_q   <= in_idx;
              tok_in_flight_q <= 1'b1;
            end
            tok_in_flight_hitless_q <= tok_run_token & tok_pending_hitless_q & ~tok_dropping_q;
            if (!tok_cls_hit) begin
              tok_pending_q <= 1'b0;
            end
            if (tok_strobe_restart) begin
              tok_rst_idx_q <= in_idx;
              tok_restart_in_flight_q <= 1'b1;
              tok_dropping_q <= 1'b0;
            end
          end

          // completion
          if (tok_token_done && !tok_strobe) begin
            tok_in_flight_q <= 1'b0;
          end
          if (tok_token_done) begin
            tok_sts_epoch_q <= tok_cmt_epoch_q;
            tok_epoch_evt_q <= 1'b1;
          end
          if (tok_gdelay_start) begin
            tok_gdelay_run_q   <= 1'b1;
            tok_gdelay_count_q <= tok_gdelay_items;
          end else if (tok_gdelay_done || (tok_strobe && tok_strobe_restart)) begin
            tok_gdelay_run_q <= 1'b0;
          end else if (tok_gdelay_step) begin
            tok_gdelay_count_q <= tok_gdelay_count_q - 1'b1;
          end
          if (tok_restart_in_flight_q && tok_item_vld && tok_item_restart) begin
            tok_restart_in_flight_q <= 1'b0;
          end

          // drops and overflows
          if (tok_drop_any) begin
            tok_dropping_q <= 1'b1;
          end
          if (sched_ovf[ch]) begin
            tok_out_drop_q <= 1'b1;
          end
        end
      end

      assign ctl_tok_stb[ch] = tok_strobe;
      assign ctl_tok_flush[ch] = tok_strobe_flush;
      assign ctl_tok_restart[ch] = tok_strobe_restart;
      assign ctl_tok_epoch[ch*MCD_EPOCH_W+:MCD_EPOCH_W] = tok_cmt_epoch_q;
      // the commit-point sample of a lane move or MODE.OFF is gated too
      assign ctl_gate[ch] = ~tok_state_run | tok_run_off | tok_run_move;
      assign ctl_lane[ch] = tok_lane_q;
      assign ctl_hold_w[ch*MCD_HOLD_W+:MCD_HOLD_W] = tok_hold_q;
      assign ctl_out_drop[ch] = tok_out_drop_q;
      assign tok_busy[ch] = tok_pending_q | tok_in_flight_q | tok_gdelay_run_q;
      assign tok_epoch_evt[ch] = tok_epoch_evt_q;
      assign tok_sts_epoch[ch*MCD_EPOCH_W+:MCD_EPOCH_W] = tok_sts_epoch_q;
      assign tok_enabled[ch] = tok_enabled_q;
      assign tok_gated[ch] = tok_state_move | tok_state_drop | tok_state_wait;
      assign tok_cmt_idx[ch*MCD_IDX_W+:MCD_IDX_W] = tok_cmt_idx_q;
      assign tok_rst_idx[ch*MCD_IDX_W+:MCD_IDX_W] = tok_rst_idx_q;
    end
  endgenerate

endmodule
