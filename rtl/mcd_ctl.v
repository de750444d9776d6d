module mcd_ctl #(
    parameter integer NUM_CHANNELS = 8,
    parameter integer NUM_LANES = 1
) (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    irq,
    in_vld,
    in_idx,
    in_ovr,
    in_ic_done,
    ctl_ic_dc_i,
    ctl_ic_dc_q,
    ctl_ic_gain,
    ctl_ic_phase,
    ctl_ic_commit,
    ctl_tok_stb,
    ctl_tok_flush,
    ctl_tok_restart,
    ctl_tok_epoch,
    ctl_gate,
    ctl_freq,
    ctl_cic_r,
    ctl_hb,
    ctl_sps,
    ctl_mod,
    ctl_lane,
    ctl_sync_en,
    ctl_sync_t,
    ctl_sync,
    ctl_loop,
    ctl_eq,
    ctl_agc,
    ctl_hold_w,
    ctl_mf_fstep,
    ctl_mf_gdelay,
    ctl_mf_load_vld,
    ctl_mf_load_ch,
    ctl_mf_load_rolloff,
    ctl_mf_load_lane,
    sched_ovf,
    out_drop,
    out_half,
    ctl_out_drop,
    demap_vld,
    demap_hdr,
    demap_lock,
    demap_carlock,
    demap_track,
    demap_slip,
    demap_mer_vld,
    demap_mer_ch,
    demap_mer
);

  `include "mcd_defs.vh"
  `include "mcd_regs.vh"
  `include "mcd_ctl_defs.vh"

  input wire clk;
  input wire rst_n;

  // register access
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [MCD_APB_AW-1:0] paddr;
  input wire [MCD_REG_W-1:0] pwdata;
  input wire [MCD_APB_STRB_W-1:0] pstrb;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [MCD_APB_PROT_W-1:0] pprot;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [MCD_REG_W-1:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire irq;

  // front end
  input wire in_vld;
  input wire [MCD_IDX_W-1:0] in_idx;
  input wire in_ovr;
  input wire in_ic_done;
  output wire [MCD_IN_COEF_W-1:0] ctl_ic_dc_i;
  output wire [MCD_IN_COEF_W-1:0] ctl_ic_dc_q;
  output wire [MCD_IN_COEF_W-1:0] ctl_ic_gain;
  output wire [MCD_IN_COEF_W-1:0] ctl_ic_phase;
  output wire ctl_ic_commit;

  // tokens and gates
  output wire [NUM_CHANNELS-1:0] ctl_tok_stb;
  output wire [NUM_CHANNELS-1:0] ctl_tok_flush;
  output wire [NUM_CHANNELS-1:0] ctl_tok_restart;
  output wire [NUM_CHANNELS*MCD_EPOCH_W-1:0] ctl_tok_epoch;
  output wire [NUM_CHANNELS-1:0] ctl_gate;

  // committed configuration
  output wire [NUM_CHANNELS*MCD_FREQ_W-1:0] ctl_freq;
  output wire [NUM_CHANNELS*MCD_CIC_R_W-1:0] ctl_cic_r;
  output wire [NUM_CHANNELS*MCD_HB_W-1:0] ctl_hb;
  output wire [NUM_CHANNELS*MCD_SPS_W-1:0] ctl_sps;
  output wire [NUM_CHANNELS*MCD_MOD_W-1:0] ctl_mod;
  output wire [NUM_CHANNELS-1:0] ctl_lane;
  output wire [NUM_CHANNELS-1:0] ctl_sync_en;
  output wire [NUM_CHANNELS*MCD_MODE_SYNC_T_W-1:0] ctl_sync_t;
  output wire [NUM_CHANNELS*MCD_REG_W-1:0] ctl_sync;
  output wire [NUM_CHANNELS*MCD_REG_W-1:0] ctl_loop;
  output wire [NUM_CHANNELS*MCD_REG_W-1:0] ctl_eq;
  output wire [NUM_CHANNELS*MCD_REG_W-1:0] ctl_agc;
  output wire [NUM_CHANNELS*MCD_HOLD_W-1:0] ctl_hold_w;
  output wire [NUM_CHANNELS*MCD_CFREQ_W-1:0] ctl_mf_fstep;
  output wire [NUM_CHANNELS*MCD_GDELAY_W-1:0] ctl_mf_gdelay;

  // matched filter bank loads
  output wire ctl_mf_load_vld;
  output wire [MCD_CH_W-1:0] ctl_mf_load_ch;
  output wire [MCD_ROLLOFF_W-1:0] ctl_mf_load_rolloff;
  output wire [MCD_LANE_W-1:0] ctl_mf_load_lane;

  // flow control
  input wire [NUM_CHANNELS-1:0] sched_ovf;
  input wire [NUM_CHANNELS-1:0] out_drop;
  input wire [NUM_CHANNELS-1:0] out_half;
  output wire [NUM_CHANNELS-1:0] ctl_out_drop;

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

  localparam integer N = NUM_CHANNELS;
  localparam integer L = NUM_LANES;

  // register file
  wire [MCD_CTL_SET_W-1:0] reg_req_set;
  wire [N-1:0] reg_commit_mask;
  wire reg_ic_commit_wr;
  wire [MCD_REG_W-1:0] reg_ic_dc;
  wire [MCD_REG_W-1:0] reg_ic_iq;
  wire [N-1:0] reg_irq_enable;
  wire reg_glb_enable;
  wire [N*MCD_EVENT_W-1:0] reg_event_clr;
  wire reg_glb_event_clr;
  wire [N-1:0] reg_drops_clr;
  wire [N-1:0] reg_errs_clr;
  wire reg_ovr_clr;

  // register contents
  wire [N*MCD_REG_W-1:0] stat_status;
  wire [N*MCD_MER_W-1:0] stat_mer;
  wire [N*MCD_IDX_W-1:0] tok_cmt_idx;
  wire [N*MCD_IDX_W-1:0] tok_rst_idx;
  wire [N*MCD_CTL_DROPS_W-1:0] stat_drops;
  wire [N*MCD_REG_W-1:0] stat_errs;
  wire [N*MCD_EVENT_W-1:0] stat_event;
  wire stat_glb_event;
  wire [MCD_CTL_OVR_W-1:0] stat_ovr_count;
  wire [MCD_IDX_W-1:0] stat_ic_idx;
  wire [MCD_IDX_W-1:0] stat_sample_idx;
  wire [L*MCD_LOAD_W-1:0] adm_lane_load;

  // admission
  wire [N-1:0] adm_start;
  wire reg_bank_busy;
  wire adm_rd_vld;
  wire [MCD_CH_W-1:0] adm_rd_ch;
  wire [N-1:0] adm_inflight;
  wire [N-1:0] adm_refuse_evt;
  wire [N*MCD_REFUSE_W-1:0] adm_reason;
  wire adm_cls_vld;
  wire [MCD_CH_W-1:0] adm_cls_ch;
  wire adm_cls_off;
  wire adm_cls_lane;
  wire adm_cls_hitless;
  wire [MCD_HOLD_W-1:0] adm_cls_hold;

  // tokens
  wire [N-1:0] tok_busy;
  wire [N-1:0] tok_epoch_evt;
  wire [N*MCD_EPOCH_W-1:0] tok_sts_epoch;
  wire [N-1:0] tok_enabled;
  wire [N-1:0] tok_gated;

  mcd_ctl_regs #(
      .NUM_CHANNELS(N),
      .NUM_LANES(L)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .adm_start(adm_start),
      .reg_bank_busy(reg_bank_busy),
      .adm_rd_vld(adm_rd_vld),
      .adm_rd_ch(adm_rd_ch),
      .reg_req_set(reg_req_set),
      .reg_commit_mask(reg_commit_mask),
      .reg_ic_commit_wr(reg_ic_commit_wr),
      .reg_ic_dc(reg_ic_dc),
      .reg_ic_iq(reg_ic_iq),
      .reg_irq_enable(reg_irq_enable),
      .reg_glb_enable(reg_glb_enable),
      .reg_event_clr(reg_event_clr),
      .reg_glb_event_clr(reg_glb_event_clr),
      .reg_drops_clr(reg_drops_clr),
      .reg_errs_clr(reg_errs_clr),
      .reg_ovr_clr(reg_ovr_clr),
      .stat_status(stat_status),
      .stat_mer(stat_mer),
      .tok_cmt_idx(tok_cmt_idx),
      .tok_rst_idx(tok_rst_idx),
      .stat_drops(stat_drops),
      .stat_errs(stat_errs),
      .stat_event(stat_event),
      .stat_glb_event(stat_glb_event),
      .stat_ovr_count(stat_ovr_count),
      .stat_ic_idx(stat_ic_idx),
      .stat_sample_idx(stat_sample_idx),
      .adm_lane_load(adm_lane_load)
  );

  mcd_ctl_adm #(
      .NUM_CHANNELS(N),
      .NUM_LANES(L)
  ) u_adm (
      .clk(clk),
      .rst_n(rst_n),
      .reg_bank_busy(reg_bank_busy),
      .adm_rd_vld(adm_rd_vld),
      .adm_rd_ch(adm_rd_ch),
      .reg_req_set(reg_req_set),
      .reg_commit_mask(reg_commit_mask),
      .tok_busy(tok_busy),
      .adm_start(adm_start),
      .adm_inflight(adm_inflight),
      .adm_refuse_evt(adm_refuse_evt),
      .adm_reason(adm_reason),
      .adm_cls_vld(adm_cls_vld),
      .adm_cls_ch(adm_cls_ch),
      .adm_cls_off(adm_cls_off),
      .adm_cls_lane(adm_cls_lane),
      .adm_cls_hitless(adm_cls_hitless),
      .adm_cls_hold(adm_cls_hold),
      .ctl_freq(ctl_freq),
      .ctl_cic_r(ctl_cic_r),
      .ctl_hb(ctl_hb),
      .ctl_sps(ctl_sps),
      .ctl_mod(ctl_mod),
      .ctl_sync_en(ctl_sync_en),
      .ctl_sync_t(ctl_sync_t),
      .ctl_sync(ctl_sync),
      .ctl_loop(ctl_loop),
      .ctl_eq(ctl_eq),
      .ctl_agc(ctl_agc),
      .ctl_mf_fstep(ctl_mf_fstep),
      .ctl_mf_gdelay(ctl_mf_gdelay),
      .ctl_mf_load_vld(ctl_mf_load_vld),
      .ctl_mf_load_ch(ctl_mf_load_ch),
      .ctl_mf_load_rolloff(ctl_mf_load_rolloff),
      .ctl_mf_load_lane(ctl_mf_load_lane),
      .adm_lane_load(adm_lane_load)
  );

  mcd_ctl_tok #(
      .NUM_CHANNELS(N),
      .NUM_LANES(L)
  ) u_tok (
      .clk(clk),
      .rst_n(rst_n),
      .in_vld(in_vld),
      .in_idx(in_idx),
      .adm_start(adm_start),
      .adm_cls_vld(adm_cls_vld),
      .adm_cls_ch(adm_cls_ch),
      .adm_cls_off(adm_cls_off),
      .adm_cls_lane(adm_cls_lane),
      .adm_cls_hitless(adm_cls_hitless),
      .adm_cls_hold(adm_cls_hold),
      .ctl_mf_gdelay(ctl_mf_gdelay),
      .ctl_tok_stb(ctl_tok_stb),
      .ctl_tok_flush(ctl_tok_flush),
      .ctl_tok_restart(ctl_tok_restart),
      .ctl_tok_epoch(ctl_tok_epoch),
      .ctl_gate(ctl_gate),
      .ctl_lane(ctl_lane),
      .ctl_hold_w(ctl_hold_w),
      .ctl_out_drop(ctl_out_drop),
      .sched_ovf(sched_ovf),
      .out_drop(out_drop),
      .out_half(out_half),
      .demap_vld(demap_vld),
      .demap_hdr(demap_hdr),
      .tok_busy(tok_busy),
      .tok_epoch_evt(tok_epoch_evt),
      .tok_sts_epoch(tok_sts_epoch),
      .tok_enabled(tok_enabled),
      .tok_gated(tok_gated),
      .tok_cmt_idx(tok_cmt_idx),
      .tok_rst_idx(tok_rst_idx)
  );

  mcd_ctl_stat #(
      .NUM_CHANNELS(N),
      .NUM_LANES(L)
  ) u_stat (
      .clk(clk),
      .rst_n(rst_n),
      .in_vld(in_vld),
      .in_idx(in_idx),
      .in_ovr(in_ovr),
      .in_ic_done(in_ic_done),
      .reg_ic_commit_wr(reg_ic_commit_wr),
      .reg_ic_dc(reg_ic_dc),
      .reg_ic_iq(reg_ic_iq),
      .ctl_ic_dc_i(ctl_ic_dc_i),
      .ctl_ic_dc_q(ctl_ic_dc_q),
      .ctl_ic_gain(ctl_ic_gain),
      .ctl_ic_phase(ctl_ic_phase),
      .ctl_ic_commit(ctl_ic_commit),
      .reg_event_clr(reg_event_clr),
      .reg_glb_event_clr(reg_glb_event_clr),
      .reg_drops_clr(reg_drops_clr),
      .reg_errs_clr(reg_errs_clr),
      .reg_ovr_clr(reg_ovr_clr),
      .reg_irq_enable(reg_irq_enable),
      .reg_glb_enable(reg_glb_enable),
      .adm_refuse_evt(adm_refuse_evt),
      .adm_reason(adm_reason),
      .adm_inflight(adm_inflight),
      .tok_busy(tok_busy),
      .tok_epoch_evt(tok_epoch_evt),
      .tok_sts_epoch(tok_sts_epoch),
      .tok_enabled(tok_enabled),
      .tok_gated(tok_gated),
      .ctl_lane(ctl_lane),
      .out_drop(out_drop),
      .sched_ovf(sched_ovf),
      .demap_vld(demap_vld),
      .demap_hdr(demap_hdr),
      .demap_lock(demap_lock),
      .demap_carlock(demap_carlock),
      .demap_track(demap_track),
      .demap_slip(demap_slip),
      .demap_mer_vld(demap_mer_vld),
      .demap_mer_ch(demap_mer_ch),
      .demap_mer(demap_mer),
      .stat_status(stat_status),
      .stat_mer(stat_mer),
      .stat_drops(stat_drops),
      .stat_errs(stat_errs),
      .stat_event(stat_event),
      .stat_glb_event(stat_glb_event),
      .stat_ovr_count(stat_ovr_count),
      .stat_ic_idx(stat_ic_idx),
      .stat_sample_idx(stat_sample_idx),
      .irq(irq)
  );

endmodule
