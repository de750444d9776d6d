module mcd_chflt #(
    parameter integer NUM_CHANNELS = 8
) (
    clk,
    rst_n,
    gain_vld,
    gain_hdr,
    gain_i,
    gain_q,
    ctl_hb,
    ctl_sps,
    chflt_vld,
    chflt_hdr,
    chflt_i,
    chflt_q
);

  `include "mcd_defs.vh"
  `include "mcd_chflt_defs.vh"

  input wire clk;
  input wire rst_n;

  input wire gain_vld;
  input wire [MCD_HDR_W-1:0] gain_hdr;
  input wire [MCD_SW-1:0] gain_i;
  input wire [MCD_SW-1:0] gain_q;

  input wire [NUM_CHANNELS*MCD_HB_W-1:0] ctl_hb;
  input wire [NUM_CHANNELS*MCD_SPS_W-1:0] ctl_sps;

  output wire chflt_vld;
  output wire [MCD_HDR_W-1:0] chflt_hdr;
  output wire [MCD_SW-1:0] chflt_i;
  output wire [MCD_SW-1:0] chflt_q;

  localparam integer N = NUM_CHANNELS;
  localparam integer AW = (N > 1) ? $clog2(N) : 1;
  localparam integer SW = MCD_SW;

  // input register
  reg chflt_vld_s0;
  reg [MCD_HDR_W-1:0] chflt_hdr_s0;
  reg [SW-1:0] chflt_i_s0;
  reg [SW-1:0] chflt_q_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chflt_vld_s0 <= 1'b0;
      chflt_hdr_s0 <= {MCD_HDR_W{1'b0}};
    end else begin
      chflt_vld_s0 <= gain_vld;
      chflt_hdr_s0 <= gain_hdr;
    end
  end

  always @(posedge clk) begin
    chflt_i_s0 <= gain_i;
    chflt_q_s0 <= gain_q;
  end

  // committed parameters of the item's channel
  wire [AW-1:0] chflt_ch_s0 = chflt_hdr_s0[MCD_HDR_CH_LSB+:AW];
  wire chflt_tok_s0 = chflt_hdr_s0[MCD_HDR_TOK];
  wire [MCD_HB_W-1:0] chflt_ctl_hb_s0 = ctl_hb[chflt_ch_s0*MCD_HB_W+:MCD_HB_W];
  wire [MCD_SPS_W-1:0] chflt_ctl_sps_s0 = ctl_sps[chflt_ch_s0*MCD_SPS_W+:MCD_SPS_W];
  wire [MCD_HB_W-1:0] chflt_new_hb_s0 =
      (chflt_ctl_hb_s0 > CHFLT_NUM_HB[MCD_HB_W-1:0]) ? CHFLT_NUM_HB[MCD_HB_W-1:0] : chflt_ctl_hb_s0;
  wire [CHFLT_SET_W-1:0] chflt_new_set_s0 =
      {2'd0, chflt_ctl_sps_s0 >= CHFLT_AA_SPS1} + {2'd0, chflt_ctl_sps_s0 >= CHFLT_AA_SPS2} +
      {2'd0, chflt_ctl_sps_s0 >= CHFLT_AA_SPS3} + {2'd0, chflt_ctl_sps_s0 >= CHFLT_AA_SPS4} +
      {2'd0, chflt_ctl_sps_s0 >= CHFLT_AA_SPS5} + {2'd0, chflt_ctl_sps_s0 >= CHFLT_AA_SPS6};

  // active parameters, switched by tok
  reg [N*CHFLT_CFG_W-1:0] chflt_active_q;

  wire [CHFLT_CFG_W-1:0] chflt_new_cfg_s0 = {chflt_new_set_s0, chflt_new_hb_s0};
  wire [CHFLT_CFG_W-1:0] chflt_cfg_s0 =
      chflt_tok_s0 ? chflt_new_cfg_s0 : chflt_active_q[chflt_ch_s0*CHFLT_CFG_W+:CHFLT_CFG_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chflt_active_q <= {(N * CHFLT_CFG_W) {1'b0}};
    end else if (chflt_vld_s0 && chflt_tok_s0) begin
      chflt_active_q[chflt_ch_s0*CHFLT_CFG_W+:CHFLT_CFG_W] <= chflt_new_cfg_s0;
    end
  end

  reg chflt_vld_s1;
  reg [MCD_HDR_W-1:0] chflt_hdr_s1;
  reg [CHFLT_CFG_W-1:0] chflt_cfg_s1;
  reg [SW-1:0] chflt_i_s1;
  reg [SW-1:0] chflt_q_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chflt_vld_s1 <= 1'b0;
      chflt_hdr_s1 <= {MCD_HDR_W{1'b0}};
      chflt_cfg_s1 <= {CHFLT_CFG_W{1'b0}};
    end else begin
      chflt_vld_s1 <= chflt_vld_s0;
      chflt_hdr_s1 <= chflt_hdr_s0;
      chflt_cfg_s1 <= chflt_cfg_s0;
    end
  end

  always @(posedge clk) begin
    chflt_i_s1 <= chflt_i_s0;
    chflt_q_s1 <= chflt_q_s0;
  end

  // halfband cascade
  wire [CHFLT_NUM_HB:0] hb_vld;
  wire [(CHFLT_NUM_HB+1)*MCD_HDR_W-1:0] hb_hdr;
  // the halfband count is not needed after the last stage
  /* verilator lint_off UNUSEDSIGNAL */
  wire [(CHFLT_NUM_HB+1)*CHFLT_CFG_W-1:0] hb_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [(CHFLT_NUM_HB+1)*SW-1:0] hb_i;
  wire [(CHFLT_NUM_HB+1)*SW-1:0] hb_q;

  assign hb_vld[0] = chflt_vld_s1;
  assign hb_hdr[0+:MCD_HDR_W] = chflt_hdr_s1;
  assign hb_cfg[0+:CHFLT_CFG_W] = chflt_cfg_s1;
  assign hb_i[0+:SW] = chflt_i_s1;
  assign hb_q[0+:SW] = chflt_q_s1;

  genvar stage;
  generate
    for (stage = 0; stage < CHFLT_NUM_HB; stage = stage + 1) begin : g_hb
      mcd_chflt_hb #(
          .NUM_CHANNELS(N),
          .STAGE(stage)
      ) u_hb (
          .clk(clk),
          .rst_n(rst_n),
          .hb_in_vld(hb_vld[stage]),
          .hb_in_hdr(hb_hdr[stage*MCD_HDR_W+:MCD_HDR_W]),
          .hb_in_cfg(hb_cfg[stage*CHFLT_CFG_W+:CHFLT_CFG_W]),
          .hb_in_i(hb_i[stage*SW+:SW]),
          .hb_in_q(hb_q[stage*SW+:SW]),
          .hb_out_vld(hb_vld[stage+1]),
          .hb_out_hdr(hb_hdr[(stage+1)*MCD_HDR_W+:MCD_HDR_W]),
          .hb_out_cfg(hb_cfg[(stage+1)*CHFLT_CFG_W+:CHFLT_CFG_W]),
          .hb_out_i(hb_i[(stage+1)*SW+:SW]),
          .hb_out_q(hb_q[(stage+1)*SW+:SW])
      );
    end
  endgenerate

  // anti-alias filter
  mcd_chflt_aa #(
      .NUM_CHANNELS(N)
  ) u_aa (
      .clk(clk),
      .rst_n(rst_n),
      .aa_in_vld(hb_vld[CHFLT_NUM_HB]),
      .aa_in_hdr(hb_hdr[CHFLT_NUM_HB*MCD_HDR_W+:MCD_HDR_W]),
      .aa_in_set(hb_cfg[CHFLT_NUM_HB*CHFLT_CFG_W+CHFLT_CFG_SET_LSB+:CHFLT_SET_W]),
      .aa_in_i(hb_i[CHFLT_NUM_HB*SW+:SW]),
      .aa_in_q(hb_q[CHFLT_NUM_HB*SW+:SW]),
      .aa_out_vld(chflt_vld),
      .aa_out_hdr(chflt_hdr),
      .aa_out_i(chflt_i),
      .aa_out_q(chflt_q)
  );

endmodule
