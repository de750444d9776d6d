module mcd_ctl_chk #(
    parameter integer NUM_CHANNELS = 8,
    parameter integer NUM_LANES = 1,
    parameter integer BANK_AW = $clog2(NUM_CHANNELS) + 1
) (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    prdata,
    pready,
    pslverr,
    irq,
    in_vld,
    in_ic_done,
    ctl_ic_commit,
    ctl_tok_stb,
    ctl_tok_flush,
    ctl_tok_restart,
    ctl_gate,
    ctl_mf_load_vld,
    ctl_mf_load_ch,
    adm_lane_load,
    adm_cls_vld,
    adm_cls_ch,
    adm_rd_vld,
    adm_rd_ch,
    bank_we,
    bank_re,
    bank_waddr,
    bank_raddr,
    bank_frozen,
    bank_req,
    reg_commit_mask,
    adm_start,
    adm_cls_off,
    adm_cls_lane,
    tok_busy,
    tok_sts_epoch,
    ctl_tok_epoch,
    stat_status,
    ctl_lane,
    demap_vld,
    demap_hdr,
    adm_vld_s0,
    adm_head,
    adm_vld_s4,
    adm_accept_s4,
    adm_range_s4,
    adm_spacing_s4,
    adm_load_ok_s4,
    adm_off_s4,
    adm_lane_s4,
    adm_overlap_s4,
    adm_ch_s4,
    adm_req_set,
    ctl_sync_en,
    ctl_sync_t,
    ctl_sync
);

  `include "mcd_defs.vh"
  `include "mcd_regs.vh"
  `include "mcd_ctl_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic psel;
  input logic penable;
  input logic pwrite;
  input logic [MCD_APB_AW-1:0] paddr;
  input logic [MCD_REG_W-1:0] prdata;
  input logic pready;
  input logic pslverr;
  input logic irq;
  input logic in_vld;
  input logic in_ic_done;
  input logic ctl_ic_commit;
  input logic [NUM_CHANNELS-1:0] ctl_tok_stb;
  input logic [NUM_CHANNELS-1:0] ctl_tok_flush;
  input logic [NUM_CHANNELS-1:0] ctl_tok_restart;
  input logic [NUM_CHANNELS-1:0] ctl_gate;
  input logic ctl_mf_load_vld;
  input logic [MCD_CH_W-1:0] ctl_mf_load_ch;
  input logic [NUM_LANES*MCD_LOAD_W-1:0] adm_lane_load;
  input logic adm_cls_vld;
  input logic [MCD_CH_W-1:0] adm_cls_ch;
  input logic adm_rd_vld;
  input logic [MCD_CH_W-1:0] adm_rd_ch;
  input logic bank_we;
  input logic bank_re;
  input logic [BANK_AW-1:0] bank_waddr;
  input logic [BANK_AW-1:0] bank_raddr;
  input logic [NUM_CHANNELS-1:0] bank_frozen;
  input logic [NUM_CHANNELS-1:0] bank_req;
  input logic [NUM_CHANNELS-1:0] reg_commit_mask;
  input logic [NUM_CHANNELS-1:0] adm_start;
  input logic adm_cls_off;
  input logic adm_cls_lane;
  input logic [NUM_CHANNELS-1:0] tok_busy;
  input logic [NUM_CHANNELS*MCD_EPOCH_W-1:0] tok_sts_epoch;
  input logic [NUM_CHANNELS*MCD_EPOCH_W-1:0] ctl_tok_epoch;
  input logic [NUM_CHANNELS*MCD_REG_W-1:0] stat_status;
  input logic [NUM_CHANNELS-1:0] ctl_lane;
  input logic [NUM_LANES-1:0] demap_vld;
  input logic [NUM_LANES*MCD_HDR_W-1:0] demap_hdr;
  input logic adm_vld_s0;
  input logic [MCD_CTL_STAMP_W-1:0] adm_head;
  input logic adm_vld_s4;
  input logic adm_accept_s4;
  input logic adm_range_s4;
  input logic adm_spacing_s4;
  input logic adm_load_ok_s4;
  input logic adm_off_s4;
  input logic adm_lane_s4;
  input logic adm_overlap_s4;
  input logic [MCD_CH_W-1:0] adm_ch_s4;
  input logic [MCD_CTL_SET_W-1:0] adm_req_set;
  input logic [NUM_CHANNELS-1:0] ctl_sync_en;
  input logic [NUM_CHANNELS*MCD_MODE_SYNC_T_W-1:0] ctl_sync_t;
  input logic [NUM_CHANNELS*MCD_REG_W-1:0] ctl_sync;

  localparam integer SYNC_FIELDS_W = 1 + MCD_MODE_SYNC_T_W + MCD_REG_W;

  wire access = psel && penable;

  // largest count of equal or of different entry pairs at a shift of 1 to 31
  function automatic int sync_overlap(input logic [MCD_REG_W-1:0] word);
    int best;
    best = 0;
    for (int sh = 1; sh < MCD_REG_W; sh++) begin
      int same;
      same = 0;
      for (int j = 0; j + sh < MCD_REG_W; j++) same += (word[j+sh] == word[j]) ? 1 : 0;
      if (same > best) best = same;
      if (MCD_REG_W - sh - same > best) best = MCD_REG_W - sh - same;
    end
    return best;
  endfunction

  // power-up values stand until the first reset event in simulation
  logic reset_seen = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // pready is registered and rises in the second cycle out of reset
  a_pready_low :
  assert property (@(posedge clk) !rst_n && !$past(rst_n) && reset_seen |-> !pready);

  a_pready_high :
  assert property (@(posedge clk) rst_n && $past(rst_n) && $past(rst_n, 2) |-> pready);

  a_prdata_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !(access && !pwrite) |-> prdata == '0);

  // the shadow banks are read in the setup phase for the access phase
  logic psel_d;
  logic [MCD_APB_AW-1:0] paddr_d;
  always_ff @(posedge clk) begin
    psel_d  <= psel;
    paddr_d <= paddr;
  end

  a_setup_phase :
  assert property (@(posedge clk) disable iff (!rst_n) access |-> psel_d && paddr_d == paddr);

  a_bank_read_ch :
  assert property (@(posedge clk) disable iff (!rst_n) adm_rd_vld |-> adm_rd_ch < NUM_CHANNELS);

  a_bank_port :
  assert property (@(posedge clk) disable iff (!rst_n) adm_rd_vld |-> !(psel && !penable));

  // the bank RAM returns x for a read that meets a write of the same word
  a_bank_rw :
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_we && bank_re |-> bank_raddr != bank_waddr);

  a_bank_frozen :
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_we |-> !(bank_frozen[bank_waddr[BANK_AW-2:0]] &&
                    bank_req[bank_waddr[BANK_AW-2:0]] == bank_waddr[BANK_AW-1]));

  a_bank_adm_frozen :
  assert property (@(posedge clk) disable iff (!rst_n)
      adm_rd_vld |-> bank_frozen[adm_rd_ch[BANK_AW-2:0]]);

  a_pslverr_idle :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> access);

  // sampled mid-cycle, because a reset that is low from time zero acts at the first edge
  always @(negedge clk) begin
    if (!rst_n) begin
      a_reset_irq : assert (!irq && !pslverr);
    end
  end

  a_ic_done :
  assert property (@(posedge clk) disable iff (!rst_n) in_ic_done |-> in_vld);

  a_ic_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_ic_commit |=> !ctl_ic_commit);

  a_mf_load_ch :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_mf_load_vld |-> ctl_mf_load_ch < NUM_CHANNELS);

  a_cls_ch :
  assert property (@(posedge clk) disable iff (!rst_n) adm_cls_vld |-> adm_cls_ch < NUM_CHANNELS);

  // the sync threshold passes the range check only in 17 to 32, and the overlap
  // refusal follows the definition over all 31 shifts
  wire [MCD_REG_W-1:0] req_mode = adm_req_set[MCD_CTL_S_MODE*MCD_REG_W+:MCD_REG_W];
  wire [MCD_REG_W-1:0] req_sync = adm_req_set[MCD_CTL_S_SYNC*MCD_REG_W+:MCD_REG_W];
  wire req_sync_en = req_mode[MCD_MODE_SYNC_EN];
  wire [MCD_MODE_SYNC_T_W-1:0] req_sync_t = req_mode[MCD_MODE_SYNC_T_LSB+:MCD_MODE_SYNC_T_W];
  wire req_t_legal = (req_sync_t >= MCD_SYNC_T_MIN) && (req_sync_t <= MCD_SYNC_T_MAX);
  wire req_overlap = req_sync_en && (sync_overlap(req_sync) >= int'(req_sync_t));

  a_sync_t_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      adm_vld_s4 && adm_range_s4 && req_sync_en |-> req_t_legal);

  a_overlap :
  assert property (@(posedge clk) disable iff (!rst_n)
      adm_vld_s4 && adm_range_s4 |-> adm_overlap_s4 == req_overlap);

  a_overlap_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      adm_vld_s4 && adm_overlap_s4 && !adm_off_s4 |-> !adm_accept_s4);

  c_overlap_refusal :
  cover property (@(posedge clk) disable iff (!rst_n)
      adm_vld_s4 && adm_range_s4 && adm_overlap_s4 && !adm_off_s4);

  c_overlap_and_load :
  cover property (@(posedge clk) disable iff (!rst_n)
      adm_vld_s4 && adm_range_s4 && adm_overlap_s4 && !adm_load_ok_s4 && !adm_off_s4);

  // decisions and enables of the cycle before, per channel
  logic out_of_reset_q = 1'b0;
  logic [NUM_CHANNELS-1:0] accepted_q;
  logic [NUM_CHANNELS-1:0] disabled_q;
  always_ff @(posedge clk) begin
    out_of_reset_q <= rst_n && reset_seen;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      accepted_q[c] <= adm_accept_s4 && (adm_ch_s4 == c);
      disabled_q[c] <= !stat_status[c*MCD_REG_W+MCD_STATUS_ENABLED];
    end
  end

  genvar ch;
  generate
    for (ch = 0; ch < NUM_CHANNELS; ch = ch + 1) begin : g_ch
      wire [SYNC_FIELDS_W-1:0] sync_fields = {
        ctl_sync_en[ch],
        ctl_sync_t[ch*MCD_MODE_SYNC_T_W+:MCD_MODE_SYNC_T_W],
        ctl_sync[ch*MCD_REG_W+:MCD_REG_W]
      };
      wire [MCD_REG_W-1:0] status = stat_status[ch*MCD_REG_W+:MCD_REG_W];

      // the sync fields reach mcd_car only from an accepted commit of the channel
      logic [SYNC_FIELDS_W-1:0] sync_fields_q;
      always_ff @(posedge clk) sync_fields_q <= sync_fields;

      a_sync_committed :
      assert property (@(posedge clk) disable iff (!rst_n)
          out_of_reset_q && sync_fields != sync_fields_q |-> accepted_q[ch]);

      // both lock bits read zero from the second cycle of a disabled channel
      a_lock_disabled :
      assert property (@(posedge clk) disable iff (!rst_n)
          out_of_reset_q && disabled_q[ch] && !status[MCD_STATUS_ENABLED] |->
          !status[MCD_STATUS_LOCK] && !status[MCD_STATUS_CARLOCK]);

      a_stb_vld :
      assert property (@(posedge clk) disable iff (!rst_n) ctl_tok_stb[ch] |-> in_vld);
      a_restart_flush :
      assert property (@(posedge clk) disable iff (!rst_n)
          ctl_tok_stb[ch] && ctl_tok_restart[ch] |-> ctl_tok_flush[ch]);
    end
  endgenerate

  genvar ln;
  generate
    for (ln = 0; ln < NUM_LANES; ln = ln + 1) begin : g_lane
      a_load_limit :
      assert property (@(posedge clk) disable iff (!rst_n) adm_lane_load[ln*MCD_LOAD_W+:MCD_LOAD_W] <= MCD_LOAD_LIMIT);
    end
  endgenerate

  // design review cases
  // a request that is not the first of its COMMIT write, tracked to the decision
  logic [MCD_CTL_STAMP_W-1:0] cov_head_q;
  logic cov_head_vld_q;
  logic [3:0] cov_same_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cov_head_vld_q <= 1'b0;
      cov_head_q <= '0;
      cov_same_q <= 4'd0;
    end else begin
      if (adm_vld_s0) begin
        cov_head_vld_q <= 1'b1;
        cov_head_q <= adm_head;
      end
      cov_same_q <= {cov_same_q[2:0], adm_vld_s0 && cov_head_vld_q && adm_head == cov_head_q};
    end
  end

  c_race_last_capacity :
  cover property (@(posedge clk) disable iff (!rst_n)
      adm_vld_s4 && cov_same_q[3] && !adm_off_s4 && adm_range_s4 && adm_spacing_s4 &&
      !adm_load_ok_s4 && $past(
      adm_accept_s4 && !adm_off_s4, 2
  ) && $past(
      adm_lane_s4, 2
  ) == adm_lane_s4);

  c_mode_off :
  cover property (@(posedge clk) disable iff (!rst_n) adm_cls_vld && adm_cls_off);

  c_commit_gated :
  cover property (@(posedge clk) disable iff (!rst_n)
      adm_cls_vld && !adm_cls_off && stat_status[adm_cls_ch*MCD_REG_W+MCD_STATUS_GATED]);

  c_shadow_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) bank_we && tok_busy[bank_waddr[BANK_AW-2:0]]);

  genvar cv;
  generate
    for (cv = 0; cv < NUM_CHANNELS; cv = cv + 1) begin : g_cover
      wire [MCD_REG_W-1:0] status = stat_status[cv*MCD_REG_W+:MCD_REG_W];

      c_commit_acquiring :
      cover property (@(posedge clk) disable iff (!rst_n)
          adm_start[cv] && status[MCD_STATUS_ENABLED] && !status[MCD_STATUS_LOCK]);

      // busy with the epoch already advanced is the wait for a hitless step
      c_commit_step_pending :
      cover property (@(posedge clk) disable iff (!rst_n)
          reg_commit_mask[cv] && tok_busy[cv] &&
          tok_sts_epoch[cv*MCD_EPOCH_W+:MCD_EPOCH_W] == ctl_tok_epoch[cv*MCD_EPOCH_W+:MCD_EPOCH_W]);
    end
  endgenerate

  generate
    if (NUM_LANES > 1) begin : g_cover_move
      logic [NUM_CHANNELS-1:0] cov_lane_q;
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cov_lane_q <= '0;
        end else if (adm_cls_vld && !adm_cls_off) begin
          cov_lane_q[adm_cls_ch] <= adm_cls_lane;
        end
      end

      for (cv = 0; cv < NUM_CHANNELS; cv = cv + 1) begin : g_ch
        wire old_lane = ctl_lane[cv];
        c_move_drain :
        cover property (@(posedge clk) disable iff (!rst_n)
            stat_status[cv*MCD_REG_W+MCD_STATUS_GATED] && cov_lane_q[cv] != old_lane &&
            demap_vld[old_lane] && demap_hdr[old_lane*MCD_HDR_W+MCD_HDR_CH_LSB+:MCD_CH_W] == cv);
      end
    end
  endgenerate

endmodule

bind mcd_ctl mcd_ctl_chk #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .NUM_LANES(NUM_LANES)
) u_mcd_ctl_chk (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .irq(irq),
    .in_vld(in_vld),
    .in_ic_done(in_ic_done),
    .ctl_ic_commit(ctl_ic_commit),
    .ctl_tok_stb(ctl_tok_stb),
    .ctl_tok_flush(ctl_tok_flush),
    .ctl_tok_restart(ctl_tok_restart),
    .ctl_gate(ctl_gate),
    .ctl_mf_load_vld(ctl_mf_load_vld),
    .ctl_mf_load_ch(ctl_mf_load_ch),
    .adm_lane_load(adm_lane_load),
    .adm_cls_vld(adm_cls_vld),
    .adm_cls_ch(adm_cls_ch),
    .adm_rd_vld(adm_rd_vld),
    .adm_rd_ch(adm_rd_ch),
    .bank_we(u_regs.reg_shadow_wr),
    .bank_re(u_regs.reg_access_re || u_regs.adm_rd_vld),
    .bank_waddr(u_regs.reg_bank_waddr),
    .bank_raddr(u_regs.reg_bank_raddr),
    .bank_frozen(u_regs.reg_bank_frozen_q),
    .bank_req(u_regs.reg_bank_req_q),
    .reg_commit_mask(reg_commit_mask),
    .adm_start(adm_start),
    .adm_cls_off(adm_cls_off),
    .adm_cls_lane(adm_cls_lane),
    .tok_busy(tok_busy),
    .tok_sts_epoch(tok_sts_epoch),
    .ctl_tok_epoch(ctl_tok_epoch),
    .stat_status(stat_status),
    .ctl_lane(ctl_lane),
    .demap_vld(demap_vld),
    .demap_hdr(demap_hdr),
    .adm_vld_s0(u_adm.adm_vld_s0),
    .adm_head(u_adm.adm_head_q),
    .adm_vld_s4(u_adm.adm_vld_s4),
    .adm_accept_s4(u_adm.adm_accept_s4),
    .adm_range_s4(u_adm.adm_range_s4),
    .adm_spacing_s4(u_adm.adm_spacing_s4),
    .adm_load_ok_s4(u_adm.adm_load_ok_s4),
    .adm_off_s4(u_adm.adm_off_s4),
    .adm_lane_s4(u_adm.adm_lane_s4),
    .adm_overlap_s4(u_adm.adm_overlap_s4),
    .adm_ch_s4(u_adm.adm_ch_s4),
    .adm_req_set(u_adm.adm_req_set_q),
    .ctl_sync_en(ctl_sync_en),
    .ctl_sync_t(ctl_sync_t),
    .ctl_sync(ctl_sync)
);
