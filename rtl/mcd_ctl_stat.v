module mcd_ctl_stat #(
    parameter integer NUM_CHANNELS = 8,
    parameter integer NUM_LANES = 1
) (
    clk,
    rst_n,
    in_vld,
    in_idx,
    in_ovr,
    in_ic_done,
    reg_ic_commit_wr,
    reg_ic_dc,
    reg_ic_iq,
    ctl_ic_dc_i,
    ctl_ic_dc_q,
    ctl_ic_gain,
    ctl_ic_phase,
    ctl_ic_commit,
    reg_event_clr,
    reg_glb_event_clr,
    reg_drops_clr,
    reg_errs_clr,
    reg_ovr_clr,
    reg_irq_enable,
    reg_glb_enable,
    adm_refuse_evt,
    adm_reason,
    adm_inflight,
    tok_busy,
    tok_epoch_evt,
    tok_sts_epoch,
    tok_enabled,
    tok_gated,
    ctl_lane,
    out_drop,
    sched_ovf,
    demap_vld,
    demap_hdr,
    demap_lock,
    demap_carlock,
    demap_track,
    demap_slip,
    demap_mer_vld,
    demap_mer_ch,
    demap_mer,
    stat_status,
    stat_mer,
    stat_drops,
    stat_errs,
    stat_event,
    stat_glb_event,
    stat_ovr_count,
    stat_ic_idx,
    stat_sample_idx,
    irq
);

  `include "mcd_defs.vh"
  `include "mcd_regs.vh"
  `include "mcd_ctl_defs.vh"

  input wire clk;
  input wire rst_n;

  // delivered samples
  input wire in_vld;
  input wire [MCD_IDX_W-1:0] in_idx;
  input wire in_ovr;
  input wire in_ic_done;

  // input correction
  input wire reg_ic_commit_wr;
  input wire [MCD_REG_W-1:0] reg_ic_dc;
  input wire [MCD_REG_W-1:0] reg_ic_iq;
  output wire [MCD_IN_COEF_W-1:0] ctl_ic_dc_i;
  output wire [MCD_IN_COEF_W-1:0] ctl_ic_dc_q;
  output wire [MCD_IN_COEF_W-1:0] ctl_ic_gain;
  output wire [MCD_IN_COEF_W-1:0] ctl_ic_phase;
  output wire ctl_ic_commit;

  // register writes
  input wire [NUM_CHANNELS*MCD_EVENT_W-1:0] reg_event_clr;
  input wire reg_glb_event_clr;
  input wire [NUM_CHANNELS-1:0] reg_drops_clr;
  input wire [NUM_CHANNELS-1:0] reg_errs_clr;
  input wire reg_ovr_clr;
  input wire [NUM_CHANNELS-1:0] reg_irq_enable;
  input wire reg_glb_enable;

  // channel state
  input wire [NUM_CHANNELS-1:0] adm_refuse_evt;
  input wire [NUM_CHANNELS*MCD_REFUSE_W-1:0] adm_reason;
  input wire [NUM_CHANNELS-1:0] adm_inflight;
  input wire [NUM_CHANNELS-1:0] tok_busy;
  input wire [NUM_CHANNELS-1:0] tok_epoch_evt;
  input wire [NUM_CHANNELS*MCD_EPOCH_W-1:0] tok_sts_epoch;
  input wire [NUM_CHANNELS-1:0] tok_enabled;
  input wire [NUM_CHANNELS-1:0] tok_gated;
  input wire [NUM_CHANNELS-1:0] ctl_lane;
  input wire [NUM_CHANNELS-1:0] out_drop;
  input wire [NUM_CHANNELS-1:0] sched_ovf;

  // demapper outputs
  input wire [NUM_LANES-1:0] demap_vld;
  input wire [NUM_LANES*MCD_HDR_W-1:0] demap_hdr;
  input wire [NUM_LANES-1:0] demap_lock;
  input wire [NUM_LANES-1:0] demap_carlock;
  input wire [NUM_LANES-1:0] demap_track;
  input wire [NUM_LANES-1:0] demap_slip;
  input wire [NUM_LANES-1:0] demap_mer_vld;
  input wire [NUM_LANES*MCD_CH_W-1:0] demap_mer_ch;
  input wire [NUM_LANES*MCD_MER_W-1:0] demap_mer;

  // register contents
  output wire [NUM_CHANNELS*MCD_REG_W-1:0] stat_status;
  output wire [NUM_CHANNELS*MCD_MER_W-1:0] stat_mer;
  output wire [NUM_CHANNELS*MCD_CTL_DROPS_W-1:0] stat_drops;
  output wire [NUM_CHANNELS*MCD_REG_W-1:0] stat_errs;
  output wire [NUM_CHANNELS*MCD_EVENT_W-1:0] stat_event;
  output wire stat_glb_event;
  output wire [MCD_CTL_OVR_W-1:0] stat_ovr_count;
  output wire [MCD_IDX_W-1:0] stat_ic_idx;
  output wire [MCD_IDX_W-1:0] stat_sample_idx;
  output wire irq;

  localparam integer N = NUM_CHANNELS;
  localparam integer L = NUM_LANES;
  localparam [MCD_CTL_DLY_W-1:0] IC_DELAY = MCD_CTL_IC_DELAY[MCD_CTL_DLY_W-1:0];

  // input correction commit
  reg [MCD_REG_W-1:0] stat_ic_dc_q;
  reg [MCD_REG_W-1:0] stat_ic_iq_q;
  reg stat_ic_pending_q;
  reg [MCD_CTL_DLY_W-1:0] stat_ic_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_ic_dc_q <= MCD_RST_IC_DC;
      stat_ic_iq_q <= MCD_RST_IC_IQ;
      stat_ic_pending_q <= 1'b0;
      stat_ic_count_q <= {MCD_CTL_DLY_W{1'b0}};
    end else if (reg_ic_commit_wr) begin
      stat_ic_dc_q <= reg_ic_dc;
      stat_ic_iq_q <= reg_ic_iq;
      stat_ic_pending_q <= 1'b1;
      stat_ic_count_q <= IC_DELAY;
    end else if (stat_ic_pending_q) begin
      if (stat_ic_count_q == {MCD_CTL_DLY_W{1'b0}}) begin
        stat_ic_pending_q <= 1'b0;
      end else begin
        stat_ic_count_q <= stat_ic_count_q - 1'b1;
      end
    end
  end

  assign ctl_ic_dc_i   = stat_ic_dc_q[0+:MCD_IN_COEF_W];
  assign ctl_ic_dc_q   = stat_ic_dc_q[MCD_IN_COEF_W+:MCD_IN_COEF_W];
  assign ctl_ic_gain   = stat_ic_iq_q[0+:MCD_IN_COEF_W];
  assign ctl_ic_phase  = stat_ic_iq_q[MCD_IN_COEF_W+:MCD_IN_COEF_W];
  assign ctl_ic_commit = stat_ic_pending_q & (stat_ic_count_q == {MCD_CTL_DLY_W{1'b0}});

  // global statistics
  reg stat_glb_event_q;
  reg [MCD_CTL_OVR_W-1:0] stat_ovr_count_q;
  reg [MCD_IDX_W-1:0] stat_ic_idx_q;
  reg [MCD_IDX_W-1:0] stat_sample_idx_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_glb_event_q <= 1'b0;
      stat_ovr_count_q <= {MCD_CTL_OVR_W{1'b0}};
      stat_ic_idx_q <= {MCD_IDX_W{1'b0}};
      stat_sample_idx_q <= {MCD_IDX_W{1'b0}};
    end else begin
      stat_glb_event_q <= in_ic_done | (stat_glb_event_q & ~reg_glb_event_clr);
      if (in_ic_done) begin
        stat_ic_idx_q <= in_idx;
      end
      if (in_vld) begin
        stat_sample_idx_q <= in_idx + 1'b1;
      end
      if (reg_ovr_clr) begin
        stat_ovr_count_q <= {MCD_CTL_OVR_W{1'b0}};
      end else if (in_ovr && stat_ovr_count_q != {MCD_CTL_OVR_W{1'b1}}) begin
        stat_ovr_count_q <= stat_ovr_count_q + 1'b1;
      end
    end
  end

  assign stat_glb_event = stat_glb_event_q;
  assign stat_ovr_count = stat_ovr_count_q;
  assign stat_ic_idx = stat_ic_idx_q;
  assign stat_sample_idx = stat_sample_idx_q;

  wire [N-1:0] stat_irq_status;

  genvar ch;
  generate
    for (ch = 0; ch < N; ch = ch + 1) begin : g_ch

      // latest demapper item and mer report, the higher lane wins
      reg stat_item_vld;
      reg stat_item_lock;
      reg stat_item_carlock;
      reg stat_item_track;
      reg stat_item_slip;
      reg stat_mer_vld;
      reg [MCD_MER_W-1:0] stat_mer_value;
      integer ln;
      always @(*) begin
        stat_item_vld = 1'b0;
        stat_item_lock = 1'b0;
        stat_item_carlock = 1'b0;
        stat_item_track = 1'b0;
        stat_item_slip = 1'b0;
        stat_mer_vld = 1'b0;
        stat_mer_value = {MCD_MER_W{1'b0}};
        for (ln = 0; ln < L; ln = ln + 1) begin
          if (demap_vld[ln] && demap_hdr[ln*MCD_HDR_W+MCD_HDR_CH_LSB+:MCD_CH_W] == ch) begin
            stat_item_vld = 1'b1;
            stat_item_lock = demap_lock[ln];
            stat_item_carlock = demap_carlock[ln];
            stat_item_track = demap_track[ln];
            stat_item_slip = demap_slip[ln];
          end
          if (demap_mer_vld[ln] && demap_mer_ch[ln*MCD_CH_W+:MCD_CH_W] == ch) begin
            stat_mer_vld   = 1'b1;
            stat_mer_value = demap_mer[ln*MCD_MER_W+:MCD_MER_W];
          end
        end
      end

      reg stat_lock_q;
      reg stat_carlock_q;
      reg stat_track_q;
      reg [MCD_MER_W-1:0] stat_mer_q;
      reg [MCD_CTL_DROPS_W-1:0] stat_drops_q;
      reg [MCD_CTL_SLIP_W-1:0] stat_slips_q;
      reg [MCD_CTL_OVF_W-1:0] stat_overflows_q;
      reg [MCD_EVENT_W-1:0] stat_event_q;

      wire stat_take = stat_item_vld & tok_enabled[ch];
      wire stat_lock_change = stat_take & (stat_item_lock != stat_lock_q);
      wire stat_slip = stat_take & stat_item_slip;
      wire [MCD_EVENT_W-1:0] stat_event_set;
      assign stat_event_set[MCD_EVENT_REFUSED] = adm_refuse_evt[ch];
      assign stat_event_set[MCD_EVENT_EPOCH] = tok_epoch_evt[ch];
      assign stat_event_set[MCD_EVENT_DROP] = out_drop[ch];
      assign stat_event_set[MCD_EVENT_OVERFLOW] = sched_ovf[ch];
      assign stat_event_set[MCD_EVENT_LOCK] = stat_lock_change;
      assign stat_event_set[MCD_EVENT_SLIP] = stat_slip;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          stat_lock_q <= 1'b0;
          stat_carlock_q <= 1'b0;
          stat_track_q <= 1'b0;
          stat_mer_q <= {MCD_MER_W{1'b0}};
          stat_drops_q <= {MCD_CTL_DROPS_W{1'b0}};
          stat_slips_q <= {MCD_CTL_SLIP_W{1'b0}};
          stat_overflows_q <= {MCD_CTL_OVF_W{1'b0}};
          stat_event_q <= {MCD_EVENT_W{1'b0}};
        end else begin
          if (!tok_enabled[ch]) begin
            stat_lock_q <= 1'b0;
            stat_carlock_q <= 1'b0;
            stat_track_q <= 1'b0;
          end else if (stat_take) begin
            stat_lock_q <= stat_item_lock;
            stat_carlock_q <= stat_item_carlock;
            stat_track_q <= stat_item_track;
          end
          if (stat_mer_vld) begin
            stat_mer_q <= stat_mer_value;
          end

          // a clearing write wins over an increment
          if (reg_drops_clr[ch]) begin
            stat_drops_q <= {MCD_CTL_DROPS_W{1'b0}};
          end else if (out_drop[ch] && stat_drops_q != {MCD_CTL_DROPS_W{1'b1}}) begin
            stat_drops_q <= stat_drops_q + 1'b1;
          end
          if (reg_errs_clr[ch]) begin
            stat_slips_q <= {MCD_CTL_SLIP_W{1'b0}};
            stat_overflows_q <= {MCD_CTL_OVF_W{1'b0}};
          end else begin
            if (stat_slip && stat_slips_q != {MCD_CTL_SLIP_W{1'b1}}) begin
              stat_slips_q <= stat_slips_q + 1'b1;
            end
            if (sched_ovf[ch] && stat_overflows_q != {MCD_CTL_OVF_W{1'b1}}) begin
              stat_overflows_q <= stat_overflows_q + 1'b1;
            end
          end

          // an event wins over a clearing write
          stat_event_q <= stat_event_set |
              (stat_event_q & ~reg_event_clr[ch*MCD_EVENT_W+:MCD_EVENT_W]);
        end
      end

      wire [MCD_REG_W-1:0] stat_status_word;
      assign stat_status_word[MCD_STATUS_EPOCH_LSB+:MCD_EPOCH_W] =
          tok_sts_epoch[ch*MCD_EPOCH_W+:MCD_EPOCH_W];
      assign stat_status_word[MCD_STATUS_LOCK] = stat_lock_q;
      assign stat_status_word[MCD_STATUS_TRACK] = stat_track_q;
      assign stat_status_word[MCD_STATUS_BUSY] = tok_busy[ch] | adm_inflight[ch];
      assign stat_status_word[MCD_STATUS_ENABLED] = tok_enabled[ch];
      assign stat_status_word[MCD_STATUS_REFUSE_LSB+:MCD_REFUSE_W] =
          adm_reason[ch*MCD_REFUSE_W+:MCD_REFUSE_W];
      assign stat_status_word[MCD_STATUS_GATED] = tok_gated[ch];
      assign stat_status_word[MCD_STATUS_LANE] = ctl_lane[ch];
      assign stat_status_word[MCD_STATUS_CARLOCK] = stat_carlock_q;
      assign stat_status_word[MCD_REG_W-1:MCD_STATUS_CARLOCK+1] =
          {(MCD_REG_W - 1 - MCD_STATUS_CARLOCK) {1'b0}};

      assign stat_status[ch*MCD_REG_W+:MCD_REG_W] = stat_status_word;
      assign stat_mer[ch*MCD_MER_W+:MCD_MER_W] = stat_mer_q;
      assign stat_drops[ch*MCD_CTL_DROPS_W+:MCD_CTL_DROPS_W] = stat_drops_q;
      assign stat_errs[ch*MCD_REG_W+:MCD_REG_W] = {stat_overflows_q, stat_slips_q};
      assign stat_event[ch*MCD_EVENT_W+:MCD_EVENT_W] = stat_event_q;
      assign stat_irq_status[ch] = |stat_event_q;
    end
  endgenerate

  assign irq = (|(stat_irq_status & reg_irq_enable)) | (stat_glb_event_q & reg_glb_enable);

endmodule
