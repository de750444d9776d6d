module mcd_top #(
    parameter integer NUM_CHANNELS = 8,
    parameter integer NUM_LANES = 1
) (
    clk,
    rst_n,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tdata,
    s_axis_tuser,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tdest,
    m_axis_tuser,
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
    irq
);

  `include "mcd_defs.vh"
  `include "mcd_regs.vh"

  input wire clk;
  input wire rst_n;

  // sample input
  input wire s_axis_tvalid;
  output wire s_axis_tready;
  input wire [2*MCD_IN_W-1:0] s_axis_tdata;
  input wire [MCD_IN_USER_W-1:0] s_axis_tuser;

  // soft decision output
  output wire m_axis_tvalid;
  input wire m_axis_tready;
  output wire [MCD_TDATA_W-1:0] m_axis_tdata;
  output wire [MCD_CH_W-1:0] m_axis_tdest;
  output wire [MCD_TUSER_W-1:0] m_axis_tuser;

  // register access
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [MCD_APB_AW-1:0] paddr;
  input wire [MCD_REG_W-1:0] pwdata;
  input wire [MCD_APB_STRB_W-1:0] pstrb;
  input wire [MCD_APB_PROT_W-1:0] pprot;
  output wire [MCD_REG_W-1:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire irq;

  localparam integer N = NUM_CHANNELS;
  localparam integer L = NUM_LANES;

  wire rst_sync_n;

  // front end
  wire in_vld;
  wire [MCD_IN_W-1:0] in_i;
  wire [MCD_IN_W-1:0] in_q;
  wire [MCD_IDX_W-1:0] in_idx;
  wire in_ovr;
  wire in_ic_done;

  // control to front end and tuners
  wire [MCD_IN_COEF_W-1:0] ctl_ic_dc_i;
  wire [MCD_IN_COEF_W-1:0] ctl_ic_dc_q;
  wire [MCD_IN_COEF_W-1:0] ctl_ic_gain;
  wire [MCD_IN_COEF_W-1:0] ctl_ic_phase;
  wire ctl_ic_commit;
  wire [N-1:0] ctl_tok_stb;
  wire [N-1:0] ctl_tok_flush;
  wire [N-1:0] ctl_tok_restart;
  wire [N*MCD_EPOCH_W-1:0] ctl_tok_epoch;
  wire [N-1:0] ctl_gate;

  // committed configuration
  wire [N*MCD_FREQ_W-1:0] ctl_freq;
  wire [N*MCD_CIC_R_W-1:0] ctl_cic_r;
  wire [N*MCD_HB_W-1:0] ctl_hb;
  wire [N*MCD_SPS_W-1:0] ctl_sps;
  wire [N*MCD_MOD_W-1:0] ctl_mod;
  wire [N-1:0] ctl_lane;
  wire [N-1:0] ctl_sync_en;
  wire [N*MCD_MODE_SYNC_T_W-1:0] ctl_sync_t;
  wire [N*MCD_REG_W-1:0] ctl_sync;
  wire [N*MCD_REG_W-1:0] ctl_loop;
  wire [N*MCD_REG_W-1:0] ctl_eq;
  wire [N*MCD_REG_W-1:0] ctl_agc;
  wire [N*MCD_HOLD_W-1:0] ctl_hold_w;
  wire [N*MCD_CFREQ_W-1:0] ctl_mf_fstep;
  wire [N*MCD_GDELAY_W-1:0] ctl_mf_gdelay;

  // matched filter bank loads
  wire ctl_mf_load_vld;
  wire [MCD_CH_W-1:0] ctl_mf_load_ch;
  wire [MCD_ROLLOFF_W-1:0] ctl_mf_load_rolloff;
  wire [MCD_LANE_W-1:0] ctl_mf_load_lane;

  // tuner outputs
  wire [N-1:0] ddc_vld;
  wire [N*MCD_HDR_W-1:0] ddc_hdr;
  wire [N*MCD_SW-1:0] ddc_i;
  wire [N*MCD_SW-1:0] ddc_q;

  // scheduler
  wire [L-1:0] sched_vld;
  wire [L*MCD_HDR_W-1:0] sched_hdr;
  wire [L*MCD_SW-1:0] sched_i;
  wire [L*MCD_SW-1:0] sched_q;
  wire [N-1:0] sched_ovf;

  // lane outputs
  wire [L-1:0] demap_vld;
  wire [L*MCD_HDR_W-1:0] demap_hdr;
  wire [L*3*MCD_LLR_W-1:0] demap_llr;
  wire [L-1:0] demap_lock;
  wire [L-1:0] demap_carlock;
  wire [L-1:0] demap_track;
  wire [L-1:0] demap_slip;
  wire [L-1:0] demap_mer_vld;
  wire [L*MCD_CH_W-1:0] demap_mer_ch;
  wire [L*MCD_MER_W-1:0] demap_mer;

  // output
  wire [N-1:0] out_drop;
  wire [N-1:0] out_half;
  wire [N-1:0] ctl_out_drop;

  mcd_rst_sync u_rst_sync (
      .clk(clk),
      .rst_n_in(rst_n),
      .rst_n_out(rst_sync_n)
  );

  mcd_in u_in (
      .clk(clk),
      .rst_n(rst_sync_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tuser(s_axis_tuser),
      .ctl_ic_dc_i(ctl_ic_dc_i),
      .ctl_ic_dc_q(ctl_ic_dc_q),
      .ctl_ic_gain(ctl_ic_gain),
      .ctl_ic_phase(ctl_ic_phase),
      .ctl_ic_commit(ctl_ic_commit),
      .in_vld(in_vld),
      .in_i(in_i),
      .in_q(in_q),
      .in_idx(in_idx),
      .in_ovr(in_ovr),
      .in_ic_done(in_ic_done)
  );

  genvar ch;
  generate
    for (ch = 0; ch < N; ch = ch + 1) begin : g_ddc
      mcd_ddc #(
          .CH(ch)
      ) u_ddc (
          .clk(clk),
          .rst_n(rst_sync_n),
          .in_vld(in_vld),
          .in_i(in_i),
          .in_q(in_q),
          .ctl_tok_stb(ctl_tok_stb[ch]),
          .ctl_tok_flush(ctl_tok_flush[ch]),
          .ctl_tok_restart(ctl_tok_restart[ch]),
          .ctl_tok_epoch(ctl_tok_epoch[ch*MCD_EPOCH_W+:MCD_EPOCH_W]),
          .ctl_gate(ctl_gate[ch]),
          .ctl_freq(ctl_freq[ch*MCD_FREQ_W+:MCD_FREQ_W]),
          .ctl_cic_r(ctl_cic_r[ch*MCD_CIC_R_W+:MCD_CIC_R_W]),
          .ddc_vld(ddc_vld[ch]),
          .ddc_hdr(ddc_hdr[ch*MCD_HDR_W+:MCD_HDR_W]),
          .ddc_i(ddc_i[ch*MCD_SW+:MCD_SW]),
          .ddc_q(ddc_q[ch*MCD_SW+:MCD_SW])
      );
    end
  endgenerate

  mcd_sched #(
      .NUM_CHANNELS(N),
      .NUM_LANES(L)
  ) u_sched (
      .clk(clk),
      .rst_n(rst_sync_n),
      .ddc_vld(ddc_vld),
      .ddc_hdr(ddc_hdr),
      .ddc_i(ddc_i),
      .ddc_q(ddc_q),
      .ctl_lane(ctl_lane),
      .ctl_hold_w(ctl_hold_w),
      .sched_vld(sched_vld),
      .sched_hdr(sched_hdr),
      .sched_i(sched_i),
      .sched_q(sched_q),
      .sched_ovf(sched_ovf)
  );

  genvar ln;
  generate
    for (ln = 0; ln < L; ln = ln + 1) begin : g_lane
      wire gain_vld;
      wire [MCD_HDR_W-1:0] gain_hdr;
      wire [MCD_SW-1:0] gain_i;
      wire [MCD_SW-1:0] gain_q;
      wire chflt_vld;
      wire [MCD_HDR_W-1:0] chflt_hdr;
      wire [MCD_SW-1:0] chflt_i;
      wire [MCD_SW-1:0] chflt_q;
      wire tim_vld;
      wire [MCD_HDR_W-1:0] tim_hdr;
      wire [MCD_SW-1:0] tim_i;
      wire [MCD_SW-1:0] tim_q;
      wire mf_vld;
      wire [MCD_HDR_W-1:0] mf_hdr;
      wire [MCD_SW-1:0] mf_i;
      wire [MCD_SW-1:0] mf_q;
      wire eq_vld;
      wire [MCD_HDR_W-1:0] eq_hdr;
      wire [MCD_SW-1:0] eq_i;
      wire [MCD_SW-1:0] eq_q;
      wire [MCD_SW-1:0] eq_mf_i;
      wire [MCD_SW-1:0] eq_mf_q;
      wire car_vld;
      wire [MCD_HDR_W-1:0] car_hdr;
      wire [MCD_SW-1:0] car_i;
      wire [MCD_SW-1:0] car_q;
      wire car_lock;
      wire car_carlock;
      wire car_track;
      wire car_slip;
      wire car_fb_vld;
      wire [MCD_CH_W-1:0] car_fb_ch;
      wire [MCD_FB_SYM_W-1:0] car_fb_sym;
      wire [MCD_SW-1:0] car_fb_err_i;
      wire [MCD_SW-1:0] car_fb_err_q;
      wire car_fb_track;
      wire [MCD_RCNT_W-1:0] car_fb_rcnt;
      wire car_est_vld;
      wire [MCD_CH_W-1:0] car_est_ch;
      wire [MCD_RCNT_W-1:0] car_est_rcnt;
      wire [MCD_FB_SYM_W-1:0] car_est_sym;
      wire [MCD_CFREQ_W-1:0] car_est_freq;
      wire car_est_acq;

      mcd_ddc_gain #(
          .NUM_CHANNELS(N)
      ) u_gain (
          .clk(clk),
          .rst_n(rst_sync_n),
          .sched_vld(sched_vld[ln]),
          .sched_hdr(sched_hdr[ln*MCD_HDR_W+:MCD_HDR_W]),
          .sched_i(sched_i[ln*MCD_SW+:MCD_SW]),
          .sched_q(sched_q[ln*MCD_SW+:MCD_SW]),
          .ctl_cic_r(ctl_cic_r),
          .gain_vld(gain_vld),
          .gain_hdr(gain_hdr),
          .gain_i(gain_i),
          .gain_q(gain_q)
      );

      mcd_chflt #(
          .NUM_CHANNELS(N)
      ) u_chflt (
          .clk(clk),
          .rst_n(rst_sync_n),
          .gain_vld(gain_vld),
          .gain_hdr(gain_hdr),
          .gain_i(gain_i),
          .gain_q(gain_q),
          .ctl_hb(ctl_hb),
          .ctl_sps(ctl_sps),
          .chflt_vld(chflt_vld),
          .chflt_hdr(chflt_hdr),
          .chflt_i(chflt_i),
          .chflt_q(chflt_q)
      );

      mcd_tim #(
          .NUM_CHANNELS(N),
          .LANE(ln)
      ) u_tim (
          .clk(clk),
          .rst_n(rst_sync_n),
          .chflt_vld(chflt_vld),
          .chflt_hdr(chflt_hdr),
          .chflt_i(chflt_i),
          .chflt_q(chflt_q),
          .ctl_sps(ctl_sps),
          .ctl_loop(ctl_loop),
          .ctl_mod(ctl_mod),
          .ctl_mf_load_vld(ctl_mf_load_vld),
          .ctl_mf_load_ch(ctl_mf_load_ch),
          .ctl_mf_load_rolloff(ctl_mf_load_rolloff),
          .ctl_mf_load_lane(ctl_mf_load_lane),
          .tim_vld(tim_vld),
          .tim_hdr(tim_hdr),
          .tim_i(tim_i),
          .tim_q(tim_q)
      );

      mcd_mf #(
          .NUM_CHANNELS(N),
          .LANE(ln)
      ) u_mf (
          .clk(clk),
          .rst_n(rst_sync_n),
          .tim_vld(tim_vld),
          .tim_hdr(tim_hdr),
          .tim_i(tim_i),
          .tim_q(tim_q),
          .ctl_mf_load_vld(ctl_mf_load_vld),
          .ctl_mf_load_ch(ctl_mf_load_ch),
          .ctl_mf_load_rolloff(ctl_mf_load_rolloff),
          .ctl_mf_load_lane(ctl_mf_load_lane),
          .ctl_mf_fstep(ctl_mf_fstep),
          .ctl_mf_gdelay(ctl_mf_gdelay),
          .ctl_hb(ctl_hb),
          .ctl_sps(ctl_sps),
          .car_est_vld(car_est_vld),
          .car_est_ch(car_est_ch),
          .car_est_rcnt(car_est_rcnt),
          .car_est_sym(car_est_sym),
          .car_est_freq(car_est_freq),
          .car_est_acq(car_est_acq),
          .mf_vld(mf_vld),
          .mf_hdr(mf_hdr),
          .mf_i(mf_i),
          .mf_q(mf_q)
      );

      mcd_eq #(
          .NUM_CHANNELS(N)
      ) u_eq (
          .clk(clk),
          .rst_n(rst_sync_n),
          .mf_vld(mf_vld),
          .mf_hdr(mf_hdr),
          .mf_i(mf_i),
          .mf_q(mf_q),
          .ctl_eq(ctl_eq),
          .ctl_agc(ctl_agc),
          .ctl_hb(ctl_hb),
          .ctl_sps(ctl_sps),
          .ctl_mod(ctl_mod),
          .car_fb_vld(car_fb_vld),
          .car_fb_ch(car_fb_ch),
          .car_fb_sym(car_fb_sym),
          .car_fb_err_i(car_fb_err_i),
          .car_fb_err_q(car_fb_err_q),
          .car_fb_track(car_fb_track),
          .car_fb_rcnt(car_fb_rcnt),
          .eq_vld(eq_vld),
          .eq_hdr(eq_hdr),
          .eq_i(eq_i),
          .eq_q(eq_q),
          .eq_mf_i(eq_mf_i),
          .eq_mf_q(eq_mf_q)
      );

      mcd_car #(
          .NUM_CHANNELS(N)
      ) u_car (
          .clk(clk),
          .rst_n(rst_sync_n),
          .eq_vld(eq_vld),
          .eq_hdr(eq_hdr),
          .eq_i(eq_i),
          .eq_q(eq_q),
          .eq_mf_i(eq_mf_i),
          .eq_mf_q(eq_mf_q),
          .ctl_mod(ctl_mod),
          .ctl_loop(ctl_loop),
          .ctl_sync(ctl_sync),
          .ctl_sync_en(ctl_sync_en),
          .ctl_sync_t(ctl_sync_t),
          .ctl_mf_fstep(ctl_mf_fstep),
          .ctl_hb(ctl_hb),
          .ctl_sps(ctl_sps),
          .car_vld(car_vld),
          .car_hdr(car_hdr),
          .car_i(car_i),
          .car_q(car_q),
          .car_lock(car_lock),
          .car_carlock(car_carlock),
          .car_track(car_track),
          .car_slip(car_slip),
          .car_fb_vld(car_fb_vld),
          .car_fb_ch(car_fb_ch),
          .car_fb_sym(car_fb_sym),
          .car_fb_err_i(car_fb_err_i),
          .car_fb_err_q(car_fb_err_q),
          .car_fb_track(car_fb_track),
          .car_fb_rcnt(car_fb_rcnt),
          .car_est_vld(car_est_vld),
          .car_est_ch(car_est_ch),
          .car_est_rcnt(car_est_rcnt),
          .car_est_sym(car_est_sym),
          .car_est_freq(car_est_freq),
          .car_est_acq(car_est_acq)
      );

      mcd_demap #(
          .NUM_CHANNELS(N)
      ) u_demap (
          .clk(clk),
          .rst_n(rst_sync_n),
          .car_vld(car_vld),
          .car_hdr(car_hdr),
          .car_i(car_i),
          .car_q(car_q),
          .car_lock(car_lock),
          .car_carlock(car_carlock),
          .car_track(car_track),
          .car_slip(car_slip),
          .ctl_mod(ctl_mod),
          .demap_vld(demap_vld[ln]),
          .demap_hdr(demap_hdr[ln*MCD_HDR_W+:MCD_HDR_W]),
          .demap_llr(demap_llr[ln*3*MCD_LLR_W+:3*MCD_LLR_W]),
          .demap_lock(demap_lock[ln]),
          .demap_carlock(demap_carlock[ln]),
          .demap_track(demap_track[ln]),
          .demap_slip(demap_slip[ln]),
          .demap_mer_vld(demap_mer_vld[ln]),
          .demap_mer_ch(demap_mer_ch[ln*MCD_CH_W+:MCD_CH_W]),
          .demap_mer(demap_mer[ln*MCD_MER_W+:MCD_MER_W])
      );
    end
  endgenerate

  mcd_out #(
      .NUM_CHANNELS(N),
      .NUM_LANES(L)
  ) u_out (
      .clk(clk),
      .rst_n(rst_sync_n),
      .demap_vld(demap_vld),
      .demap_hdr(demap_hdr),
      .demap_llr(demap_llr),
      .demap_lock(demap_lock),
      .demap_slip(demap_slip),
      .ctl_out_drop(ctl_out_drop),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tdest(m_axis_tdest),
      .m_axis_tuser(m_axis_tuser),
      .out_drop(out_drop),
      .out_half(out_half)
  );

  mcd_ctl #(
      .NUM_CHANNELS(N),
      .NUM_LANES(L)
  ) u_ctl (
      .clk(clk),
      .rst_n(rst_sync_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .in_vld(in_vld),
      .in_idx(in_idx),
      .in_ovr(in_ovr),
      .in_ic_done(in_ic_done),
      .ctl_ic_dc_i(ctl_ic_dc_i),
      .ctl_ic_dc_q(ctl_ic_dc_q),
      .ctl_ic_gain(ctl_ic_gain),
      .ctl_ic_phase(ctl_ic_phase),
      .ctl_ic_commit(ctl_ic_commit),
      .ctl_tok_stb(ctl_tok_stb),
      .ctl_tok_flush(ctl_tok_flush),
      .ctl_tok_restart(ctl_tok_restart),
      .ctl_tok_epoch(ctl_tok_epoch),
      .ctl_gate(ctl_gate),
      .ctl_freq(ctl_freq),
      .ctl_cic_r(ctl_cic_r),
      .ctl_hb(ctl_hb),
      .ctl_sps(ctl_sps),
      .ctl_mod(ctl_mod),
      .ctl_lane(ctl_lane),
      .ctl_sync_en(ctl_sync_en),
      .ctl_sync_t(ctl_sync_t),
      .ctl_sync(ctl_sync),
      .ctl_loop(ctl_loop),
      .ctl_eq(ctl_eq),
      .ctl_agc(ctl_agc),
      .ctl_hold_w(ctl_hold_w),
      .ctl_mf_fstep(ctl_mf_fstep),
      .ctl_mf_gdelay(ctl_mf_gdelay),
      .ctl_mf_load_vld(ctl_mf_load_vld),
      .ctl_mf_load_ch(ctl_mf_load_ch),
      .ctl_mf_load_rolloff(ctl_mf_load_rolloff),
      .ctl_mf_load_lane(ctl_mf_load_lane),
      .sched_ovf(sched_ovf),
      .out_drop(out_drop),
      .out_half(out_half),
      .ctl_out_drop(ctl_out_drop),
      .demap_vld(demap_vld),
      .demap_hdr(demap_hdr),
      .demap_lock(demap_lock),
      .demap_carlock(demap_carlock),
      .demap_track(demap_track),
      .demap_slip(demap_slip),
      .demap_mer_vld(demap_mer_vld),
      .demap_mer_ch(demap_mer_ch),
      .demap_mer(demap_mer)
  );

endmodule
