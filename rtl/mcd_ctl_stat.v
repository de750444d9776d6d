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
    rd_status,
    rd_mer,
    rd_drops,
    rd_errs,
    rd_event,
    rd_glb_event,
    rd_ovr_count,
    rd_ic_idx,
    rd_sample_idx,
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
  output wire [NUM_CHANNELS*MCD_REG_W-1:0] rd_status;
  output wire [NUM_CHANNELS*MCD_MER_W-1:0] rd_mer;
  output wire [NUM_CHANNELS*MCD_CTL_DROPS_W-1:0] rd_drops;
  output wire [NUM_CHANNELS*MCD_REG_W-1:0] rd_errs;
  output wire [NUM_CHANNELS*MCD_EVENT_W-1:0] rd_event;
  output reg rd_glb_event;
  output reg [MCD_CTL_OVR_W-1:0] rd_ovr_count;
  output reg [MCD_IDX_W-1:0] rd_ic_idx;
  output reg [MCD_IDX_W-1:0] rd_sample_idx;
  output wire irq;

  localparam integer N = NUM_CHANNELS;
  localparam integer L = NUM_LANES;
  localparam [MCD_CTL_DLY_W-1:0] IC_DELAY = MCD_CTL_IC_DELAY[MCD_CTL_DLY_W-1:0];

  // input correction commit
  reg [31:0] ic_dc_q;
  reg [31:0] ic_iq_q;
  reg ic_pend_q;
  reg [MCD_CTL_DLY_W-1:0] ic_cnt_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ic_dc_q   <= MCD_RST_IC_DC;
      ic_iq_q   <= MCD_RST_IC_IQ;
      ic_pend_q <= 1'b0;
      ic_cnt_q  <= {MCD_CTL_DLY_W{1'b0}};
    end else if (reg_ic_commit_wr) begin
      ic_dc_q   <= reg_ic_dc;
      ic_iq_q   <= reg_ic_iq;
      ic_pend_q <= 1'b1;
      ic_cnt_q  <= IC_DELAY;
    end else if (ic_pend_q) begin
      if (ic_cnt_q == {MCD_CTL_DLY_W{1'b0}}) begin
        ic_pend_q <= 1'b0;
      end else begin
        ic_cnt_q <= ic_cnt_q - 1'b1;
      end
    end
  end

  assign ctl_ic_dc_i   = ic_dc_q[15:0];
  assign ctl_ic_dc_q   = ic_dc_q[31:16];
  assign ctl_ic_gain   = ic_iq_q[15:0];
  assign ctl_ic_phase  = ic_iq_q[31:16];
  assign ctl_ic_commit = ic_pend_q & (ic_cnt_q == {MCD_CTL_DLY_W{1'b0}});

  // global statistics
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_glb_event <= 1'b0;
      rd_ovr_count <= 32'd0;
      rd_ic_idx <= {MCD_IDX_W{1'b0}};
      rd_sample_idx <= {MCD_IDX_W{1'b0}};
    end else begin
      rd_glb_event <= in_ic_done | (rd_glb_event & ~reg_glb_event_clr);
      if (in_ic_done) begin
        rd_ic_idx <= in_idx;
      end
      if (in_vld) begin
        rd_sample_idx <= in_idx + 1'b1;
      end
      if (reg_ovr_clr) begin
        rd_ovr_count <= 32'd0;
      end else if (in_ovr && rd_ovr_count != 32'hFFFF_FFFF) begin
        rd_ovr_count <= rd_ovr_count + 1'b1;
      end
    end
  end

  wire [N-1:0] irq_status;

  genvar ch;
  generate
    for (ch = 0; ch < N; ch = ch + 1) begin : g_ch

      // latest demapper item and mer report, the higher lane wins
      reg item_vld;
      reg item_lock;
      reg item_carlock;
      reg item_track;
      reg item_slip;
      reg mer_vld;
      reg [MCD_MER_W-1:0] mer_value;
      integer ln;
      always @(*) begin
        item_vld = 1'b0;
        item_lock = 1'b0;
        item_carlock = 1'b0;
        item_track = 1'b0;
        item_slip = 1'b0;
        mer_vld = 1'b0;
        mer_value = {MCD_MER_W{1'b0}};
        for (ln = 0; ln < L; ln = ln + 1) begin
          if (demap_vld[ln] && demap_hdr[ln*MCD_HDR_W+MCD_HDR_CH_LSB+:MCD_CH_W] == ch) begin
            item_vld = 1'b1;
            item_lock = demap_lock[ln];
            item_carlock = demap_carlock[ln];
            item_track = demap_track[ln];
            item_slip = demap_slip[ln];
          end
          if (demap_mer_vld[ln] && demap_mer_ch[ln*MCD_CH_W+:MCD_CH_W] == ch) begin
            mer_vld   = 1'b1;
            mer_value = demap_mer[ln*MCD_MER_W+:MCD_MER_W];
          end
        end
      end

      reg lock_q;
      reg carlock_q;
      reg track_q;
      reg [MCD_MER_W-1:0] mer_q;
      reg [MCD_CTL_DROPS_W-1:0] drops_q;
      reg [MCD_CTL_SLIP_W-1:0] slips_q;
      reg [MCD_CTL_OVF_W-1:0] ovfs_q;
      reg [5:0] event_q;

      wire take = item_vld & tok_enabled[ch];
      wire lock_change = take & (item_lock != lock_q);
      wire slip = take & item_slip;
      wire [5:0] event_set;
      assign event_set[MCD_EVENT_REFUSED] = adm_refuse_evt[ch];
      assign event_set[MCD_EVENT_EPOCH] = tok_epoch_evt[ch];
      assign event_set[MCD_EVENT_DROP] = out_drop[ch];
      assign event_set[MCD_EVENT_OVERFLOW] = sched_ovf[ch];
      assign event_set[MCD_EVENT_LOCK] = lock_change;
      assign event_set[MCD_EVENT_SLIP] = slip;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          lock_q <= 1'b0;
          carlock_q <= 1'b0;
          track_q <= 1'b0;
          mer_q <= {MCD_MER_W{1'b0}};
          drops_q <= {MCD_CTL_DROPS_W{1'b0}};
          slips_q <= {MCD_CTL_SLIP_W{1'b0}};
          ovfs_q <= {MCD_CTL_OVF_W{1'b0}};
          event_q <= 6'd0;
        end else begin
          if (!tok_enabled[ch]) begin
            lock_q <= 1'b0;
            carlock_q <= 1'b0;
            track_q <= 1'b0;
          end else if (take) begin
            lock_q <= item_lock;
            carlock_q <= item_carlock;
            track_q <= item_track;
          end
          if (mer_vld) begin
            mer_q <= mer_value;
          end

          // a clearing write wins over an increment
          if (reg_drops_clr[ch]) begin
            drops_q <= {MCD_CTL_DROPS_W{1'b0}};
          end else if (out_drop[ch] && drops_q != {MCD_CTL_DROPS_W{1'b1}}) begin
            drops_q <= drops_q + 1'b1;
          end
          if (reg_errs_clr[ch]) begin
            slips_q <= {MCD_CTL_SLIP_W{1'b0}};
            ovfs_q  <= {MCD_CTL_OVF_W{1'b0}};
          end else begin
            if (slip && slips_q != {MCD_CTL_SLIP_W{1'b1}}) begin
              slips_q <= slips_q + 1'b1;
            end
            if (sched_ovf[ch] && ovfs_q != {MCD_CTL_OVF_W{1'b1}}) begin
              ovfs_q <= ovfs_q + 1'b1;
            end
          end

          // an event wins over a clearing write
          event_q <= event_set | (event_q & ~reg_event_clr[ch*6+:6]);
        end
      end

      wire [31:0] status;
      assign status[MCD_STATUS_EPOCH_LSB+:MCD_EPOCH_W] = tok_sts_epoch[ch*MCD_EPOCH_W+:MCD_EPOCH_W];
      assign status[MCD_STATUS_LOCK] = lock_q;
      assign status[MCD_STATUS_TRACK] = track_q;
      assign status[MCD_STATUS_BUSY] = tok_busy[ch] | adm_inflight[ch];
      assign status[MCD_STATUS_ENABLED] = tok_enabled[ch];
      assign status[MCD_STATUS_REFUSE_LSB+:3] = adm_reason[ch*3+:3];
      assign status[MCD_STATUS_GATED] = tok_gated[ch];
      assign status[MCD_STATUS_LANE] = ctl_lane[ch];
      assign status[MCD_STATUS_CARLOCK] = carlock_q;
      assign status[31:MCD_STATUS_CARLOCK+1] = {(31 - MCD_STATUS_CARLOCK) {1'b0}};

      assign rd_status[ch*32+:32] = status;
      assign rd_mer[ch*16+:16] = mer_q;
      assign rd_drops[ch*16+:16] = drops_q;
      assign rd_errs[ch*32+:32] = {ovfs_q, slips_q};
      assign rd_event[ch*6+:6] = event_q;
      assign irq_status[ch] = |event_q;
    end
  endgenerate

  assign irq = (|(irq_status & reg_irq_enable)) | (rd_glb_event & reg_glb_enable);

endmodule
