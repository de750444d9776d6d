module mcd_ctl_chk #(
    parameter integer NUM_CHANNELS = 8,
    parameter integer NUM_LANES = 1,
    parameter integer BANK_AW = $clog2(NUM_CHANNELS) + 1
) (
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [11:0] paddr,
    input logic [31:0] prdata,
    input logic pready,
    input logic pslverr,
    input logic irq,
    input logic in_vld,
    input logic in_ic_done,
    input logic ctl_ic_commit,
    input logic [NUM_CHANNELS-1:0] ctl_tok_stb,
    input logic [NUM_CHANNELS-1:0] ctl_tok_flush,
    input logic [NUM_CHANNELS-1:0] ctl_tok_restart,
    input logic [NUM_CHANNELS-1:0] ctl_gate,
    input logic ctl_mf_load_vld,
    input logic [4:0] ctl_mf_load_ch,
    input logic [NUM_LANES*16-1:0] adm_lane_load,
    input logic adm_cls_vld,
    input logic [4:0] adm_cls_ch,
    input logic adm_rd_vld,
    input logic [4:0] adm_rd_ch,
    input logic bank_we,
    input logic bank_re,
    input logic [BANK_AW-1:0] bank_waddr,
    input logic [BANK_AW-1:0] bank_raddr,
    input logic [NUM_CHANNELS-1:0] bank_frozen,
    input logic [NUM_CHANNELS-1:0] bank_req
);

  wire  access = psel && penable;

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
  assert property (@(posedge clk) disable iff (!rst_n) !(access && !pwrite) |-> prdata == 32'd0);

  // the shadow banks are read in the setup phase for the access phase
  logic psel_d;
  logic [11:0] paddr_d;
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

  genvar ch;
  generate
    for (ch = 0; ch < NUM_CHANNELS; ch = ch + 1) begin : g_ch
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
      assert property (@(posedge clk) disable iff (!rst_n) adm_lane_load[ln*16+:16] <= 16'd3686);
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
    .bank_we(u_regs.shadow_wr),
    .bank_re(u_regs.acc_re || u_regs.adm_rd_vld),
    .bank_waddr(u_regs.bank_waddr),
    .bank_raddr(u_regs.bank_raddr),
    .bank_frozen(u_regs.frozen_q),
    .bank_req(u_regs.bank_req_q)
);
