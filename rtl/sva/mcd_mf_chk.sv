module mcd_mf_chk #(
    parameter integer NUM_CHANNELS = 8,
    parameter integer AW = 3,
    parameter integer LANE = 0,
    parameter integer ROM_W = 170,
    parameter integer BANK_W = 99
) (
    clk,
    rst_n,
    tim_vld,
    tim_hdr,
    mf_vld,
    mf_hdr,
    load_vld,
    load_ch,
    load_lane,
    est_vld,
    est_ch,
    est_rcnt,
    est_sym,
    bank,
    coef_we,
    coef_waddr,
    coef_re,
    coef_raddr,
    rom_vld,
    rom_coef,
    acq_coef,
    droop_coef,
    ctl_hb,
    ctl_sps,
    item_vld,
    item_acq,
    item_droop,
    item_bin,
    item_word,
    item_coef,
    droop_banks,
    droop_q,
    line_we,
    line_waddr,
    line_re,
    line_raddr,
    line_flush,
    ctx_we,
    ctx_waddr,
    ctx_re,
    ctx_raddr,
    ctx_flush,
    est_we,
    est_waddr,
    est_re,
    est_raddr,
    crot_vld,
    crot_drop,
    crot_arm,
    crot_armed,
    crot_flush,
    crot_pend,
    crot_load,
    crot_acq,
    crot_pend_acq,
    crot_ch
);

  `include "mcd_defs.vh"
  `include "mcd_mf_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic tim_vld;
  input logic [MCD_HDR_W-1:0] tim_hdr;
  input logic mf_vld;
  input logic [MCD_HDR_W-1:0] mf_hdr;
  input logic load_vld;
  input logic [MCD_CH_W-1:0] load_ch;
  input logic [MCD_LANE_W-1:0] load_lane;
  input logic est_vld;
  input logic [MCD_CH_W-1:0] est_ch;
  input logic [MCD_RCNT_W-1:0] est_rcnt;
  input logic [MCD_FB_SYM_W-1:0] est_sym;
  input logic [NUM_CHANNELS-1:0] bank;
  input logic coef_we;
  input logic [AW:0] coef_waddr;
  input logic coef_re;
  input logic [AW:0] coef_raddr;
  input logic rom_vld;
  input logic [ROM_W-1:0] rom_coef;
  input logic [ROM_W-1:0] acq_coef;
  input logic [MF_DROOP_BINS*ROM_W-1:0] droop_coef;
  input logic [NUM_CHANNELS*MCD_HB_W-1:0] ctl_hb;
  input logic [NUM_CHANNELS*MCD_SPS_W-1:0] ctl_sps;
  input logic item_vld;
  input logic item_acq;
  input logic item_droop;
  input logic [MF_DROOP_BIN_W-1:0] item_bin;
  input logic [BANK_W:0] item_word;
  input logic [BANK_W-1:0] item_coef;
  input logic [MF_DROOP_BINS*BANK_W-1:0] droop_banks;
  input logic [NUM_CHANNELS-1:0] droop_q;
  input logic line_we;
  input logic [AW-1:0] line_waddr;
  input logic line_re;
  input logic [AW-1:0] line_raddr;
  input logic line_flush;
  input logic ctx_we;
  input logic [AW-1:0] ctx_waddr;
  input logic ctx_re;
  input logic [AW-1:0] ctx_raddr;
  input logic ctx_flush;
  input logic est_we;
  input logic [AW-1:0] est_waddr;
  input logic est_re;
  input logic [AW-1:0] est_raddr;
  input logic crot_vld;
  input logic crot_drop;
  input logic crot_arm;
  input logic crot_armed;
  input logic crot_flush;
  input logic crot_pend;
  input logic crot_load;
  input logic crot_acq;
  input logic crot_pend_acq;
  input logic [AW-1:0] crot_ch;

  localparam integer N = NUM_CHANNELS;

  logic [4:0] in_ch;
  logic [4:0] out_ch;
  logic [3:0] in_epoch[N];
  logic [3:0] out_epoch[N];
  logic [1:0] in_rcnt[N];
  logic [7:0] in_sym[N];
  logic [(2<<AW)-1:0] coef_written;
  logic [N-1:0] line_written;
  logic [N-1:0] ctx_written;
  logic [N-1:0] est_written;
  logic [7:0] est_ahead;

  // estimates dropped for their tag, and armed steps replaced by a token
  int unsigned drops;
  int unsigned replaced;

  assign in_ch = tim_hdr[12:8];
  assign out_ch = mf_hdr[12:8];
  assign est_ahead = est_sym + 8'(MCD_EST_DELAY) - in_sym[est_ch[AW-1:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < N; c++) begin
        in_epoch[c] <= '0;
        out_epoch[c] <= '0;
        in_rcnt[c] <= '0;
        in_sym[c] <= '0;
      end
      coef_written <= '0;
      line_written <= '0;
      ctx_written <= '0;
      est_written <= '0;
      drops <= 0;
      replaced <= 0;
    end else begin
      if (tim_vld && tim_hdr[0]) in_epoch[in_ch] <= tim_hdr[7:4];
      if (tim_vld) begin
        in_rcnt[in_ch] <= in_rcnt[in_ch] + 2'(tim_hdr[1]);
        in_sym[in_ch]  <= (tim_hdr[1] ? 8'd0 : in_sym[in_ch]) + 8'(tim_hdr[3]);
      end
      if (mf_vld && mf_hdr[0]) out_epoch[out_ch] <= mf_hdr[7:4];
      if (coef_we) coef_written[coef_waddr] <= 1'b1;
      if (line_we) line_written[line_waddr] <= 1'b1;
      if (ctx_we) ctx_written[ctx_waddr] <= 1'b1;
      if (est_we) est_written[est_waddr] <= 1'b1;
      if (crot_vld && crot_drop) drops <= drops + 1;
      if (crot_vld && crot_arm && crot_armed) replaced <= replaced + 1;
    end
  end

  a_in_channel :
  assert property (@(posedge clk) disable iff (!rst_n) tim_vld |-> in_ch < N);

  a_in_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
      tim_vld && !tim_hdr[0] |-> tim_hdr[7:4] == in_epoch[in_ch]);

  a_out_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
      mf_vld && !mf_hdr[0] |-> mf_hdr[7:4] == out_epoch[out_ch]);

  a_in_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      tim_vld ##1 tim_vld |-> tim_hdr[12:8] != $past(
      tim_hdr[12:8]
  ));

  // every item leaves after a fixed latency with its header
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) tim_vld |-> ##MF_LATENCY mf_vld && mf_hdr == $past(
      tim_hdr, MF_LATENCY
  ));

  a_no_item_gap :
  assert property (@(posedge clk) disable iff (!rst_n) !tim_vld |-> ##MF_LATENCY !mf_vld);

  // an estimate of the current restart comes before its load symbol has passed
  a_est_channel :
  assert property (@(posedge clk) disable iff (!rst_n) est_vld |-> est_ch < N);

  a_est_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      est_vld && est_rcnt == in_rcnt[est_ch[AW-1:0]] |-> est_ahead < 8'd128);

  // ram collisions and reads of words never written
  a_coef_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      coef_we && coef_re |-> coef_waddr != coef_raddr);

  a_line_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_we && line_re |-> line_waddr != line_raddr);

  a_ctx_collision :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_we && ctx_re |-> ctx_waddr != ctx_raddr);

  a_est_collision :
  assert property (@(posedge clk) disable iff (!rst_n) est_we && est_re |-> est_waddr != est_raddr);

  a_coef_written :
  assert property (@(posedge clk) disable iff (!rst_n) coef_re |-> coef_written[coef_raddr]);

  a_line_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_re && !line_flush |-> line_written[line_raddr]);

  a_ctx_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_re && !ctx_flush |-> ctx_written[ctx_raddr]);

  a_est_written :
  assert property (@(posedge clk) disable iff (!rst_n) est_re |-> est_written[est_raddr]);

  // a load of this lane is written two cycles later, others never
  a_load_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_vld && load_lane == LANE |-> ##2 coef_we && coef_waddr[AW-1:0] == $past(
      load_ch[AW-1:0], 2
  ));

  a_load_other_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(load_vld && load_lane == LANE) |-> ##2 !coef_we);

  // every tap of a design fits the width its bank field keeps
  function automatic logic bank_fits(input logic [MF_PAIRS*MF_COEF_W-1:0] coef);
    logic [MF_COEF_W-1:0] tap;
    integer bits;
    bank_fits = 1'b1;
    for (int pair = 0; pair < MF_PAIRS; pair++) begin
      tap  = coef[pair*MF_COEF_W+:MF_COEF_W];
      bits = MF_COEF_BITS[pair*4+:4];
      if ($signed(tap) != ($signed(tap << (MF_COEF_W - bits)) >>> (MF_COEF_W - bits))) begin
        bank_fits = 1'b0;
      end
    end
  endfunction

  a_rom_fits :
  assert property (@(posedge clk) disable iff (!rst_n) rom_vld |-> bank_fits(rom_coef));

  a_acq_fits :
  assert property (@(posedge clk) disable iff (!rst_n) bank_fits(acq_coef));

  function automatic logic droop_fits(input logic [MF_DROOP_BINS*ROM_W-1:0] table_in);
    droop_fits = 1'b1;
    for (int b = 0; b < MF_DROOP_BINS; b++) begin
      if (!bank_fits(table_in[b*ROM_W+:ROM_W])) droop_fits = 1'b0;
    end
  endfunction

  a_droop_fits :
  assert property (@(posedge clk) disable iff (!rst_n) droop_fits(droop_coef));

  // the committed DECIM of a channel holds while its token is taken
  logic [MF_DROOP_BIN_W:0] decim_s[6];
  logic [5:0] decim_tok;
  logic [AW-1:0] decim_ch[6];

  function automatic logic [MF_DROOP_BIN_W:0] decim_of(input logic [AW-1:0] ch);
    logic [MCD_SPS_W-1:0] sps;
    sps = ctl_sps[ch*MCD_SPS_W+:MCD_SPS_W];
    return {
      ctl_hb[ch*MCD_HB_W+:MCD_HB_W] == '0 && sps[MCD_SPS_W-1-:3] == 3'd1,
      sps[MCD_SPS_W-4-:MF_DROOP_BIN_W]
    };
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decim_tok <= '0;
    end else begin
      decim_tok <= {decim_tok[4:0], tim_vld && tim_hdr[0]};
    end
  end

  always_ff @(posedge clk) begin
    decim_ch[0] <= in_ch[AW-1:0];
    decim_s[0]  <= decim_of(in_ch[AW-1:0]);
    for (int s = 1; s < 6; s++) begin
      decim_ch[s] <= decim_ch[s-1];
      decim_s[s]  <= decim_s[s-1];
    end
  end

  a_decim_stable :
  assert property (@(posedge clk) disable iff (!rst_n) decim_tok[5] |-> decim_of(
      decim_ch[5]
  ) == decim_s[5]);

  // an item uses its bank once the estimate is loaded, and a droop channel its bin
  a_design_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      item_vld && !item_acq |-> item_coef == item_word[BANK_W-1:0]);

  a_design_droop :
  assert property (@(posedge clk) disable iff (!rst_n)
      item_vld && item_acq && item_droop |-> item_coef == droop_banks[item_bin*BANK_W+:BANK_W]);

  // a load lands on the idle bank
  a_load_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      coef_we |-> coef_waddr[AW] != bank[coef_waddr[AW-1:0]]);

  c_drop :
  cover property (@(posedge clk) disable iff (!rst_n) crot_vld && crot_drop);

  c_replaced :
  cover property (@(posedge clk) disable iff (!rst_n) crot_vld && crot_arm && crot_armed);

  // design review cases
  c_flush_estimate :
  cover property (@(posedge clk) disable iff (!rst_n) crot_vld && crot_flush && crot_pend);

  c_step_estimate :
  cover property (@(posedge clk) disable iff (!rst_n) crot_vld && crot_arm && crot_pend);

  c_acquisition_end :
  cover property (@(posedge clk) disable iff (!rst_n)
      crot_vld && crot_load && crot_acq && !crot_pend_acq);

  c_acquisition_kept :
  cover property (@(posedge clk) disable iff (!rst_n)
      crot_vld && crot_load && crot_acq && crot_pend_acq);

  c_droop_end :
  cover property (@(posedge clk) disable iff (!rst_n)
      crot_vld && crot_load && crot_acq && !crot_pend_acq && droop_q[crot_ch]);

  c_droop_narrow :
  cover property (@(posedge clk) disable iff (!rst_n)
      item_vld && item_acq && item_droop && item_word[BANK_W]);

endmodule

bind mcd_mf mcd_mf_chk #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .AW(AW),
    .LANE(LANE),
    .ROM_W(COEF_W),
    .BANK_W(BANK_W)
) u_mf_chk (
    .clk(clk),
    .rst_n(rst_n),
    .tim_vld(tim_vld),
    .tim_hdr(tim_hdr),
    .mf_vld(mf_vld),
    .mf_hdr(mf_hdr),
    .load_vld(ctl_mf_load_vld),
    .load_ch(ctl_mf_load_ch),
    .load_lane(ctl_mf_load_lane),
    .est_vld(car_est_vld),
    .est_ch(car_est_ch),
    .est_rcnt(car_est_rcnt),
    .est_sym(car_est_sym),
    .bank(mf_bank_q),
    .coef_we(u_coef.we),
    .coef_waddr(u_coef.waddr),
    .coef_re(u_coef.re),
    .coef_raddr(u_coef.raddr),
    .rom_vld(mf_load_vld_l1),
    .rom_coef(mf_load_coef_l1),
    .acq_coef(mf_acq_coef),
    .droop_coef(mf_droop_table),
    .ctl_hb(ctl_hb),
    .ctl_sps(ctl_sps),
    .item_vld(mf_vld_s7),
    .item_acq(mf_acq_s7),
    .item_droop(mf_droop_s7),
    .item_bin(mf_bin_s7),
    .item_word(mf_word_s7),
    .item_coef(mf_coef_s7),
    .droop_banks(mf_droop_banks),
    .droop_q(mf_droop_q),
    .line_we(u_line.we),
    .line_waddr(u_line.waddr),
    .line_re(u_line.re),
    .line_raddr(u_line.raddr),
    .line_flush(mf_hdr_s5[1]),
    .ctx_we(u_crot.u_ctx.we),
    .ctx_waddr(u_crot.u_ctx.waddr),
    .ctx_re(u_crot.u_ctx.re),
    .ctx_raddr(u_crot.u_ctx.raddr),
    .ctx_flush(u_crot.crot_flush_s0),
    .est_we(u_crot.u_est.we),
    .est_waddr(u_crot.u_est.waddr),
    .est_re(u_crot.u_est.re),
    .est_raddr(u_crot.u_est.raddr),
    .crot_vld(u_crot.crot_vld_s0),
    .crot_drop(u_crot.crot_drop_s0),
    .crot_arm(u_crot.crot_arm_s0),
    .crot_armed(u_crot.crot_armed_q[u_crot.crot_ch_s0]),
    .crot_flush(u_crot.crot_flush_s0),
    .crot_pend(u_crot.crot_pend_s0),
    .crot_load(u_crot.crot_load_s0),
    .crot_acq(u_crot.crot_acq_q[u_crot.crot_ch_s0]),
    .crot_pend_acq(u_crot.crot_pend_acq_s0),
    .crot_ch(u_crot.crot_ch_s0)
);
