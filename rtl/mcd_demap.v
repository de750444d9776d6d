module mcd_demap #(
    parameter integer NUM_CHANNELS = 8
) (
    clk,
    rst_n,
    car_vld,
    car_hdr,
    car_i,
    car_q,
    car_lock,
    car_carlock,
    car_track,
    car_slip,
    ctl_mod,
    demap_vld,
    demap_hdr,
    demap_llr,
    demap_lock,
    demap_carlock,
    demap_track,
    demap_slip,
    demap_mer_vld,
    demap_mer_ch,
    demap_mer
);

  `include "mcd_defs.vh"
  `include "mcd_demap_defs.vh"

  input wire clk;
  input wire rst_n;

  // symbol input
  input wire car_vld;
  input wire [MCD_HDR_W-1:0] car_hdr;
  input wire [MCD_SW-1:0] car_i;
  input wire [MCD_SW-1:0] car_q;
  input wire car_lock;
  input wire car_carlock;
  input wire car_track;
  input wire car_slip;

  // committed configuration
  input wire [NUM_CHANNELS*MCD_MOD_W-1:0] ctl_mod;

  // soft decisions
  output wire demap_vld;
  output wire [MCD_HDR_W-1:0] demap_hdr;
  output wire [MCD_LLR_WORD_W-1:0] demap_llr;
  output wire demap_lock;
  output wire demap_carlock;
  output wire demap_track;
  output wire demap_slip;

  // modulation error ratio
  output wire demap_mer_vld;
  output wire [MCD_CH_W-1:0] demap_mer_ch;
  output wire [MCD_MER_W-1:0] demap_mer;

  localparam integer N = NUM_CHANNELS;
  localparam integer AW = (N > 1) ? $clog2(N) : 1;
  localparam integer FLAGS_W = DEMAP_FLAGS_W;
  localparam integer ROT_W = DEMAP_YW + 16;
  localparam integer DQ_W = DEMAP_YW + 18;
  localparam signed [ROT_W-1:0] ROT_ROUND = {
    {(ROT_W - DEMAP_Q) {1'b0}}, 1'b1, {(DEMAP_Q - 1) {1'b0}}
  };
  localparam signed [DQ_W-1:0] DQ_ROUND = {{(DQ_W - DEMAP_Q) {1'b0}}, 1'b1, {(DEMAP_Q - 1) {1'b0}}};

  // input item
  wire [MCD_CH_W-1:0] demap_ch_s0 = car_hdr[MCD_HDR_CH_LSB+:MCD_CH_W];
  wire [AW-1:0] demap_idx_s0 = demap_ch_s0[AW-1:0];
  wire demap_tok_s0 = car_vld & car_hdr[MCD_HDR_TOK];
  wire demap_unused = ^demap_ch_s0;

  // per-channel active modulation
  reg [N*MCD_MOD_W-1:0] demap_act_mod_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      demap_act_mod_q <= {N * MCD_MOD_W{1'b0}};
    end else if (demap_tok_s0) begin
      demap_act_mod_q[demap_idx_s0*MCD_MOD_W+:MCD_MOD_W] <=
          ctl_mod[demap_idx_s0*MCD_MOD_W+:MCD_MOD_W];
    end
  end

  // carrier lock, delayed as the flags of the item
  reg [DEMAP_LATENCY-1:0] demap_carlock_dly;

  always @(posedge clk) begin
    demap_carlock_dly <= {demap_carlock_dly[DEMAP_LATENCY-2:0], car_carlock};
  end

  assign demap_carlock = demap_carlock_dly[DEMAP_LATENCY-1];

  // symbol rounded to z
  localparam signed [MCD_SW:0] Z_HALF = 1 <<< (DEMAP_Y_SHIFT - 1);
  wire signed [MCD_SW:0] demap_zi_sum_s0 = $signed({car_i[MCD_SW-1], car_i}) + Z_HALF;
  wire signed [MCD_SW:0] demap_zq_sum_s0 = $signed({car_q[MCD_SW-1], car_q}) + Z_HALF;
  wire signed [MCD_SW:0] demap_zi_shift_s0 = demap_zi_sum_s0 >>> DEMAP_Y_SHIFT;
  wire signed [MCD_SW:0] demap_zq_shift_s0 = demap_zq_sum_s0 >>> DEMAP_Y_SHIFT;
  wire demap_zi_fits_s0 = (demap_zi_shift_s0[MCD_SW:DEMAP_YW-1] == {(MCD_SW - DEMAP_YW + 2) {1'b0}}) ||
      (demap_zi_shift_s0[MCD_SW:DEMAP_YW-1] == {(MCD_SW - DEMAP_YW + 2) {1'b1}});
  wire demap_zq_fits_s0 = (demap_zq_shift_s0[MCD_SW:DEMAP_YW-1] == {(MCD_SW - DEMAP_YW + 2) {1'b0}}) ||
      (demap_zq_shift_s0[MCD_SW:DEMAP_YW-1] == {(MCD_SW - DEMAP_YW + 2) {1'b1}});
  wire [DEMAP_YW-1:0] demap_zi_s0 = demap_zi_fits_s0 ? demap_zi_shift_s0[DEMAP_YW-1:0] :
      {demap_zi_shift_s0[MCD_SW], {(DEMAP_YW - 1) {~demap_zi_shift_s0[MCD_SW]}}};
  wire [DEMAP_YW-1:0] demap_zq_s0 = demap_zq_fits_s0 ? demap_zq_shift_s0[DEMAP_YW-1:0] :
      {demap_zq_shift_s0[MCD_SW], {(DEMAP_YW - 1) {~demap_zq_shift_s0[MCD_SW]}}};

  wire [MCD_MOD_W-1:0] demap_mod_s0 = car_hdr[MCD_HDR_TOK] ?
      ctl_mod[demap_idx_s0*MCD_MOD_W+:MCD_MOD_W] :
      demap_act_mod_q[demap_idx_s0*MCD_MOD_W+:MCD_MOD_W];

  // stage 1
  reg demap_vld_s1;
  reg [MCD_HDR_W-1:0] demap_hdr_s1;
  reg [FLAGS_W-1:0] demap_flags_s1;
  reg [MCD_MOD_W-1:0] demap_mod_s1;
  reg signed [DEMAP_YW-1:0] demap_yi_s1;
  reg signed [DEMAP_YW-1:0] demap_yq_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      demap_vld_s1 <= 1'b0;
    end else begin
      demap_vld_s1 <= car_vld;
    end
  end

  always @(posedge clk) begin
    demap_hdr_s1 <= car_hdr;
    demap_flags_s1 <= {car_slip, car_track, car_lock};
    demap_mod_s1 <= demap_mod_s0;
    demap_yi_s1 <= demap_zi_s0;
    demap_yq_s1 <= demap_zq_s0;
  end

  wire [DEMAP_YW-1:0] demap_abs_i_s1 = demap_yi_s1[DEMAP_YW-1] ? ~demap_yi_s1 + 1'b1 : demap_yi_s1;
  wire [DEMAP_YW-1:0] demap_abs_q_s1 = demap_yq_s1[DEMAP_YW-1] ? ~demap_yq_s1 + 1'b1 : demap_yq_s1;

  // stage 2
  reg demap_vld_s2;
  reg [MCD_HDR_W-1:0] demap_hdr_s2;
  reg [FLAGS_W-1:0] demap_flags_s2;
  reg [MCD_MOD_W-1:0] demap_mod_s2;
  reg signed [DEMAP_YW-1:0] demap_yi_s2;
  reg signed [DEMAP_YW-1:0] demap_yq_s2;
  reg [DEMAP_YW-1:0] demap_abs_i_s2;
  reg [DEMAP_YW-1:0] demap_abs_q_s2;
  reg signed [ROT_W-1:0] demap_rot_c_s2;
  reg signed [ROT_W-1:0] demap_rot_p_s2;
  reg signed [ROT_W-1:0] demap_rot_m_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      demap_vld_s2 <= 1'b0;
    end else begin
      demap_vld_s2 <= demap_vld_s1;
    end
  end

  // pi/8 turn from three products, cos (yi + yq), (cos + sin) yq and
  // (cos - sin) yi
  localparam integer ROT_TERMS = 3;
  localparam [ROT_TERMS*32-1:0] ROT_K = {DEMAP_K_DIFF, DEMAP_K_SUM, DEMAP_K_COS};
  wire [DEMAP_YW:0] demap_rot_sum_s1 = $signed(demap_yi_s1) + $signed(demap_yq_s1);
  wire [ROT_TERMS*(DEMAP_YW+1)-1:0] demap_rot_in_s1 = {
    demap_yi_s1[DEMAP_YW-1], demap_yi_s1, demap_yq_s1[DEMAP_YW-1], demap_yq_s1, demap_rot_sum_s1
  };
  wire [ROT_TERMS*ROT_W-1:0] demap_rot_s1;

  genvar tm;
  generate
    for (tm = 0; tm < ROT_TERMS; tm = tm + 1) begin : g_rot
      mcd_demap_cmul #(
          .IW(DEMAP_YW + 1),
          .OW(ROT_W),
          .K(ROT_K[tm*32+:32]),
          .SIGNED(1)
      ) u_cmul (
          .cmul_in (demap_rot_in_s1[tm*(DEMAP_YW+1)+:DEMAP_YW+1]),
          .cmul_out(demap_rot_s1[tm*ROT_W+:ROT_W])
      );
    end
  endgenerate

  always @(posedge clk) begin
    demap_hdr_s2 <= demap_hdr_s1;
    demap_flags_s2 <= demap_flags_s1;
    demap_mod_s2 <= demap_mod_s1;
    demap_yi_s2 <= demap_yi_s1;
    demap_yq_s2 <= demap_yq_s1;
    demap_abs_i_s2 <= demap_abs_i_s1;
    demap_abs_q_s2 <= demap_abs_q_s1;
    demap_rot_c_s2 <= demap_rot_s1[0*ROT_W+:ROT_W];
    demap_rot_p_s2 <= demap_rot_s1[1*ROT_W+:ROT_W];
    demap_rot_m_s2 <= demap_rot_s1[2*ROT_W+:ROT_W];
  end

  // turn by pi/8 and sector terms
  // u fits in 20 bits, the upper bits only repeat the sign
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [ROT_W-1:0] demap_ui_full_s2 = (demap_rot_c_s2 - demap_rot_p_s2 + ROT_ROUND) >>> DEMAP_Q;
  wire signed [ROT_W-1:0] demap_uq_full_s2 = (demap_rot_c_s2 - demap_rot_m_s2 + ROT_ROUND) >>> DEMAP_Q;
  /* verilator lint_on UNUSEDSIGNAL */

  // squares of the magnitudes, q above i
  wire [2*DEMAP_YW-1:0] demap_abs_s2 = {demap_abs_q_s2, demap_abs_i_s2};
  wire [4*DEMAP_YW-1:0] demap_pow_s2;
  wire [2*DEMAP_YW-1:0] demap_pow_i_s2 = demap_pow_s2[0+:2*DEMAP_YW];
  wire [2*DEMAP_YW-1:0] demap_pow_q_s2 = demap_pow_s2[2*DEMAP_YW+:2*DEMAP_YW];

  mcd_demap_sq #(
      .W(DEMAP_YW),
      .LANES(2)
  ) u_sq_abs (
      .sq_in (demap_abs_s2),
      .sq_out(demap_pow_s2)
  );

  reg demap_vld_s3;
  reg [MCD_HDR_W-1:0] demap_hdr_s3;
  reg [FLAGS_W-1:0] demap_flags_s3;
  reg [MCD_MOD_W-1:0] demap_mod_s3;
  reg signed [DEMAP_YW-1:0] demap_yi_s3;
  reg signed [DEMAP_YW-1:0] demap_yq_s3;
  reg [DEMAP_YW-1:0] demap_abs_i_s3;
  reg [DEMAP_YW-1:0] demap_abs_q_s3;
  reg [2*DEMAP_YW-1:0] demap_pow_i_s3;
  reg [2*DEMAP_YW-1:0] demap_pow_q_s3;
  reg signed [DEMAP_YW+1:0] demap_ui_s3;
  reg signed [DEMAP_YW+1:0] demap_uq_s3;
  reg [DEMAP_YW:0] demap_abs_sum_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      demap_vld_s3 <= 1'b0;
    end else begin
      demap_vld_s3 <= demap_vld_s2;
    end
  end

  always @(posedge clk) begin
    demap_hdr_s3 <= demap_hdr_s2;
    demap_flags_s3 <= demap_flags_s2;
    demap_mod_s3 <= demap_mod_s2;
    demap_yi_s3 <= demap_yi_s2;
    demap_yq_s3 <= demap_yq_s2;
    demap_abs_i_s3 <= demap_abs_i_s2;
    demap_abs_q_s3 <= demap_abs_q_s2;
    demap_pow_i_s3 <= demap_pow_i_s2;
    demap_pow_q_s3 <= demap_pow_q_s2;
    demap_ui_s3 <= demap_ui_full_s2[DEMAP_YW+1:0];
    demap_uq_s3 <= demap_uq_full_s2[DEMAP_YW+1:0];
    demap_abs_sum_s3 <= demap_abs_i_s2 + demap_abs_q_s2;
  end

  // sector, diagonal projection and bit terms
  wire [  DEMAP_YW+6:0] demap_abs_i_scaled_s3 = {demap_abs_i_s3, {DEMAP_TAN_SHIFT{1'b0}}};
  wire [  DEMAP_YW+6:0] demap_abs_q_scaled_s3 = {demap_abs_q_s3, {DEMAP_TAN_SHIFT{1'b0}}};
  wire [DEMAP_YW+7-1:0] demap_tan_i_s3;

  mcd_demap_cmul #(
      .IW(DEMAP_YW),
      .OW(DEMAP_YW + 7),
      .K(DEMAP_TAN_NUM),
      .SIGNED(0)
  ) u_cmul_tan_i_s3 (
      .cmul_in (demap_abs_i_s3),
      .cmul_out(demap_tan_i_s3)
  );

  wire [DEMAP_YW+7-1:0] demap_tan_q_s3;

  mcd_demap_cmul #(
      .IW(DEMAP_YW),
      .OW(DEMAP_YW + 7),
      .K(DEMAP_TAN_NUM),
      .SIGNED(0)
  ) u_cmul_tan_q_s3 (
      .cmul_in (demap_abs_q_s3),
      .cmul_out(demap_tan_q_s3)
  );

  wire demap_near_i_s3 = demap_abs_q_scaled_s3 <= demap_tan_i_s3;
  wire demap_near_q_s3 = demap_abs_i_scaled_s3 <= demap_tan_q_s3;
  wire [DEMAP_YW+16-1:0] demap_diag_prod_s3;

  mcd_demap_cmul #(
      .IW(DEMAP_YW + 1),
      .OW(DEMAP_YW + 16),
      .K(DEMAP_K_INV_SQRT2),
      .SIGNED(0)
  ) u_cmul_diag_prod_s3 (
      .cmul_in (demap_abs_sum_s3),
      .cmul_out(demap_diag_prod_s3)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  wire [DEMAP_YW+15:0] demap_diag_full_s3 = demap_diag_prod_s3 + ROT_ROUND[DEMAP_YW+15:0];
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [DEMAP_YW+1:0] demap_abs_ui_s3 = demap_ui_s3[DEMAP_YW+1] ? -demap_ui_s3 : demap_ui_s3;
  wire signed [DEMAP_YW+1:0] demap_abs_uq_s3 = demap_uq_s3[DEMAP_YW+1] ? -demap_uq_s3 : demap_uq_s3;

  reg demap_vld_s4;
  reg [MCD_HDR_W-1:0] demap_hdr_s4;
  reg [FLAGS_W-1:0] demap_flags_s4;
  reg [MCD_MOD_W-1:0] demap_mod_s4;
  reg [2*DEMAP_YW:0] demap_pow_s4;
  reg [DEMAP_YW-1:0] demap_abs_i_s4;
  reg [DEMAP_YW-1:0] demap_abs_q_s4;
  reg demap_near_i_s4;
  reg demap_near_q_s4;
  reg [DEMAP_YW+1:0] demap_diag_s4;
  reg signed [DEMAP_YW+1:0] demap_ui_s4;
  reg signed [DEMAP_YW+1:0] demap_uq_s4;
  reg signed [DEMAP_YW+1:0] demap_abs_ui_s4;
  reg signed [DEMAP_YW+1:0] demap_abs_uq_s4;
  reg signed [DEMAP_YW+2:0] demap_du_s4;
  reg signed [DEMAP_YW-1:0] demap_yi_s4;
  reg signed [DEMAP_YW-1:0] demap_yq_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      demap_vld_s4 <= 1'b0;
    end else begin
      demap_vld_s4 <= demap_vld_s3;
    end
  end

  always @(posedge clk) begin
    demap_hdr_s4 <= demap_hdr_s3;
    demap_flags_s4 <= demap_flags_s3;
    demap_mod_s4 <= demap_mod_s3;
    demap_pow_s4 <= demap_pow_i_s3 + demap_pow_q_s3;
    demap_abs_i_s4 <= demap_abs_i_s3;
    demap_abs_q_s4 <= demap_abs_q_s3;
    demap_near_i_s4 <= demap_near_i_s3;
    demap_near_q_s4 <= demap_near_q_s3;
    demap_diag_s4 <= demap_diag_full_s3[DEMAP_YW+15:DEMAP_Q];
    demap_ui_s4 <= demap_ui_s3;
    demap_uq_s4 <= demap_uq_s3;
    demap_abs_ui_s4 <= demap_abs_ui_s3;
    demap_abs_uq_s4 <= demap_abs_uq_s3;
    demap_du_s4 <= demap_abs_ui_s3 - demap_abs_uq_s3;
    demap_yi_s4 <= demap_yi_s3;
    demap_yq_s4 <= demap_yq_s3;
  end

  // projection and block sums
  wire [DEMAP_SUMS_W-1:0] demap_sums_rdata_s4;
  wire demap_sums_we_s4;
  wire [AW-1:0] demap_sums_waddr_s4;
  wire [DEMAP_SUMS_W-1:0] demap_sums_wdata_s4;

  mcd_ram_1r1w #(
      .DW(DEMAP_SUMS_W),
      .DEPTH(N)
  ) u_sums_ram (
      .clk(clk),
      .we(demap_sums_we_s4),
      .waddr(demap_sums_waddr_s4),
      .wdata(demap_sums_wdata_s4),
      .re(demap_vld_s3),
      .raddr(demap_hdr_s3[MCD_HDR_CH_LSB+:AW]),
      .rdata(demap_sums_rdata_s4)
  );

  wire [DEMAP_SUMS_W-1:0] demap_sums_s4 = demap_hdr_s4[MCD_HDR_FLUSH] ?
      {DEMAP_SUMS_W{1'b0}} : demap_sums_rdata_s4;
  wire demap_diag_dec_s4 = (demap_mod_s4 == MCD_MOD_QPSK) ||
      ((demap_mod_s4 != MCD_MOD_BPSK) && !demap_near_i_s4 && !demap_near_q_s4);
  wire demap_q_dec_s4 = (demap_mod_s4 != MCD_MOD_BPSK) && (demap_mod_s4 != MCD_MOD_QPSK) &&
      !demap_near_i_s4 && demap_near_q_s4;
  wire [DEMAP_YW+1:0] demap_r_s4 = demap_diag_dec_s4 ? demap_diag_s4 :
      (demap_q_dec_s4 ? {2'b00, demap_abs_q_s4} : {2'b00, demap_abs_i_s4});

  wire [DEMAP_SP_W-1:0] demap_sp_s4 = demap_sums_s4[DEMAP_SP_W-1:0];
  wire [DEMAP_SR_W-1:0] demap_sr_s4 = demap_sums_s4[DEMAP_SP_W+:DEMAP_SR_W];
  wire [DEMAP_BLOCK_LOG2-1:0] demap_count_s4 = demap_sums_s4[DEMAP_SP_W+DEMAP_SR_W+:DEMAP_BLOCK_LOG2];
  wire demap_valid_s4 = demap_sums_s4[DEMAP_SUMS_W-1];
  wire [DEMAP_SP_W-1:0] demap_sp_new_s4 = demap_sp_s4 +
      {{(DEMAP_SP_W - 2 * DEMAP_YW - 1) {1'b0}}, demap_pow_s4};
  wire [DEMAP_SR_W-1:0] demap_sr_new_s4 = demap_sr_s4 + {{(DEMAP_SR_W - DEMAP_YW - 2) {1'b0}}, demap_r_s4};
  wire demap_end_s4 = &demap_count_s4;

  assign demap_sums_we_s4 = demap_vld_s4;
  assign demap_sums_waddr_s4 = demap_hdr_s4[MCD_HDR_CH_LSB+:AW];
  assign demap_sums_wdata_s4 = demap_end_s4 ? {1'b1, {(DEMAP_SUMS_W - 1) {1'b0}}} : {
    demap_valid_s4, demap_count_s4 + 1'b1, demap_sr_new_s4, demap_sp_new_s4
  };

  // 8psk products

  reg demap_vld_s5;
  reg [MCD_HDR_W-1:0] demap_hdr_s5;
  reg [FLAGS_W-1:0] demap_flags_s5;
  reg [MCD_MOD_W-1:0] demap_mod_s5;
  reg demap_valid_s5;
  reg demap_end_s5;
  reg [DEMAP_SP_W-1:0] demap_sp_s5;
  reg [DEMAP_SR_W-1:0] demap_sr_s5;
  reg demap_pos_ui_s5;
  reg demap_pos_uq_s5;
  reg demap_sel1_s5;
  reg demap_sel2_s5;
  reg signed [DQ_W-1:0] demap_b2_axis_s5;
  reg signed [DQ_W-1:0] demap_b1_axis_s5;
  reg signed [DQ_W-1:0] demap_b0_s5;
  reg signed [DEMAP_YW-1:0] demap_yi_s5;
  reg signed [DQ_W-1:0] demap_dq_rt2_i_s5;
  reg signed [DQ_W-1:0] demap_dq_rt2_q_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      demap_vld_s5 <= 1'b0;
    end else begin
      demap_vld_s5 <= demap_vld_s4;
    end
  end

  // bit terms, operands sign-extended to the widest
  localparam integer BIT_TERMS = 5;
  localparam integer TERM_IN_W = DEMAP_YW + 3;
  localparam [BIT_TERMS*32-1:0] TERM_K = {
    DEMAP_K_SQRT2, DEMAP_K_SQRT2, DEMAP_K_DIFF, DEMAP_K_2SIN, DEMAP_K_2SIN
  };
  wire [BIT_TERMS*TERM_IN_W-1:0] demap_term_in_s4 = {
    {{3{demap_yq_s4[DEMAP_YW-1]}}, demap_yq_s4},
    {{3{demap_yi_s4[DEMAP_YW-1]}}, demap_yi_s4},
    demap_du_s4,
    {demap_ui_s4[DEMAP_YW+1], demap_ui_s4},
    {demap_uq_s4[DEMAP_YW+1], demap_uq_s4}
  };
  wire [BIT_TERMS*DQ_W-1:0] demap_term_s4;

  generate
    for (tm = 0; tm < BIT_TERMS; tm = tm + 1) begin : g_term
      mcd_demap_cmul #(
          .IW(TERM_IN_W),
          .OW(DQ_W),
          .K(TERM_K[tm*32+:32]),
          .SIGNED(1)
      ) u_cmul (
          .cmul_in (demap_term_in_s4[tm*TERM_IN_W+:TERM_IN_W]),
          .cmul_out(demap_term_s4[tm*DQ_W+:DQ_W])
      );
    end
  endgenerate

  always @(posedge clk) begin
    demap_hdr_s5 <= demap_hdr_s4;
    demap_flags_s5 <= demap_flags_s4;
    demap_mod_s5 <= demap_mod_s4;
    demap_valid_s5 <= demap_valid_s4;
    demap_end_s5 <= demap_vld_s4 & demap_end_s4;
    demap_sp_s5 <= demap_sp_new_s4;
    demap_sr_s5 <= demap_sr_new_s4;
    demap_pos_ui_s5 <= ~demap_ui_s4[DEMAP_YW+1];
    demap_pos_uq_s5 <= ~demap_uq_s4[DEMAP_YW+1];
    demap_sel1_s5 <= demap_abs_uq_s4 >= demap_abs_ui_s4;
    demap_sel2_s5 <= demap_abs_ui_s4 >= demap_abs_uq_s4;
    demap_b2_axis_s5 <= demap_term_s4[0*DQ_W+:DQ_W];
    demap_b1_axis_s5 <= demap_term_s4[1*DQ_W+:DQ_W];
    demap_b0_s5 <= demap_term_s4[2*DQ_W+:DQ_W];
    demap_yi_s5 <= demap_yi_s4;
    demap_dq_rt2_i_s5 <= demap_term_s4[3*DQ_W+:DQ_W];
    demap_dq_rt2_q_s5 <= demap_term_s4[4*DQ_W+:DQ_W];
  end

  // distance differences per bit, the off-axis 8psk forms as the axis term
  // plus or minus the bit 0 term
  wire signed [DQ_W-1:0] demap_b0_ui_s5 = demap_pos_ui_s5 ? demap_b0_s5 : -demap_b0_s5;
  wire signed [DQ_W-1:0] demap_b0_uq_s5 = demap_pos_uq_s5 ? demap_b0_s5 : -demap_b0_s5;
  wire signed [DQ_W-1:0] demap_dq1_8psk_s5 = demap_sel1_s5 ? demap_b1_axis_s5 :
      demap_b1_axis_s5 + demap_b0_ui_s5;
  wire signed [DQ_W-1:0] demap_dq2_8psk_s5 = demap_sel2_s5 ? demap_b2_axis_s5 :
      demap_b2_axis_s5 - demap_b0_uq_s5;
  reg signed [DQ_W-1:0] demap_dq0_s5;
  reg signed [DQ_W-1:0] demap_dq1_s5;
  reg signed [DQ_W-1:0] demap_dq2_s5;

  always @(*) begin
    case (demap_mod_s5)
      MCD_MOD_BPSK: begin
        demap_dq0_s5 = {
          {(DQ_W - DEMAP_YW - DEMAP_K_TWO_LOG2) {demap_yi_s5[DEMAP_YW-1]}},
          demap_yi_s5,
          {DEMAP_K_TWO_LOG2{1'b0}}
        };
        demap_dq1_s5 = {DQ_W{1'b0}};
        demap_dq2_s5 = {DQ_W{1'b0}};
      end
      MCD_MOD_QPSK: begin
        demap_dq0_s5 = demap_dq_rt2_i_s5;
        demap_dq1_s5 = demap_dq_rt2_q_s5;
        demap_dq2_s5 = {DQ_W{1'b0}};
      end
      default: begin
        demap_dq0_s5 = demap_b0_s5;
        demap_dq1_s5 = demap_dq1_8psk_s5;
        demap_dq2_s5 = demap_dq2_8psk_s5;
      end
    endcase
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [DQ_W-1:0] demap_d0_full_s5 = (demap_dq0_s5 + DQ_ROUND) >>> DEMAP_Q;
  wire signed [DQ_W-1:0] demap_d1_full_s5 = (demap_dq1_s5 + DQ_ROUND) >>> DEMAP_Q;
  wire signed [DQ_W-1:0] demap_d2_full_s5 = (demap_dq2_s5 + DQ_ROUND) >>> DEMAP_Q;
  /* verilator lint_on UNUSEDSIGNAL */

  // squares of the amplitude sum, split in halves of 14 bits
  localparam integer HALF_W = DEMAP_SR_W / 2;
  wire [  HALF_W-1:0] demap_sr_hi_s5 = demap_sr_s5[DEMAP_SR_W-1:HALF_W];
  wire [  HALF_W-1:0] demap_sr_lo_s5 = demap_sr_s5[HALF_W-1:0];

  // outer partial squares, hh above ll
  wire [4*HALF_W-1:0] demap_sr_sq_s5;

  mcd_demap_sq #(
      .W(HALF_W),
      .LANES(2)
  ) u_sq_sr (
      .sq_in (demap_sr_s5),
      .sq_out(demap_sr_sq_s5)
  );

  reg demap_vld_s6;
  reg [MCD_HDR_W-1:0] demap_hdr_s6;
  reg [FLAGS_W-1:0] demap_flags_s6;
  reg [MCD_MOD_W-1:0] demap_mod_s6;
  reg demap_valid_s6;
  reg demap_end_s6;
  reg [DEMAP_SP_W-1:0] demap_sp_s6;
  reg [DEMAP_SR_W-1:0] demap_sr_s6;
  reg signed [DEMAP_D_W-1:0] demap_d0_s6;
  reg signed [DEMAP_D_W-1:0] demap_d1_s6;
  reg signed [DEMAP_D_W-1:0] demap_d2_s6;
  reg [2*HALF_W-1:0] demap_sq_hh_s6;
  reg [2*HALF_W-1:0] demap_sq_hl_s6;
  reg [2*HALF_W-1:0] demap_sq_ll_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      demap_vld_s6 <= 1'b0;
      demap_end_s6 <= 1'b0;
    end else begin
      demap_vld_s6 <= demap_vld_s5;
      demap_end_s6 <= demap_end_s5;
    end
  end

  always @(posedge clk) begin
    demap_hdr_s6 <= demap_hdr_s5;
    demap_flags_s6 <= demap_flags_s5;
    demap_mod_s6 <= demap_mod_s5;
    demap_valid_s6 <= demap_valid_s5;
    demap_sp_s6 <= demap_sp_s5;
    demap_sr_s6 <= demap_sr_s5;
    demap_d0_s6 <= demap_d0_full_s5[DEMAP_D_W-1:0];
    demap_d1_s6 <= demap_d1_full_s5[DEMAP_D_W-1:0];
    demap_d2_s6 <= demap_d2_full_s5[DEMAP_D_W-1:0];
    demap_sq_hh_s6 <= demap_sr_sq_s5[2*HALF_W+:2*HALF_W];
    demap_sq_hl_s6 <= demap_sr_hi_s5 * demap_sr_lo_s5;
    demap_sq_ll_s6 <= demap_sr_sq_s5[0+:2*HALF_W];
  end

  // block-end estimate, scale and llr rounding
  mcd_demap_est #(
      .NUM_CHANNELS(N)
  ) u_est (
      .clk(clk),
      .rst_n(rst_n),
      .demap_vld_s6(demap_vld_s6),
      .demap_hdr_s6(demap_hdr_s6),
      .demap_flags_s6(demap_flags_s6),
      .demap_mod_s6(demap_mod_s6),
      .demap_valid_s6(demap_valid_s6),
      .demap_end_s6(demap_end_s6),
      .demap_sp_s6(demap_sp_s6),
      .demap_sr_s6(demap_sr_s6),
      .demap_d0_s6(demap_d0_s6),
      .demap_d1_s6(demap_d1_s6),
      .demap_d2_s6(demap_d2_s6),
      .demap_sq_hh_s6(demap_sq_hh_s6),
      .demap_sq_hl_s6(demap_sq_hl_s6),
      .demap_sq_ll_s6(demap_sq_ll_s6),
      .demap_vld(demap_vld),
      .demap_hdr(demap_hdr),
      .demap_llr(demap_llr),
      .demap_lock(demap_lock),
      .demap_track(demap_track),
      .demap_slip(demap_slip),
      .demap_mer_vld(demap_mer_vld),
      .demap_mer_ch(demap_mer_ch),
      .demap_mer(demap_mer)
  );

endmodule
