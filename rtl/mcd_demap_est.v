module mcd_demap_est #(
    parameter integer NUM_CHANNELS = 8
) (
    clk,
    rst_n,
    demap_vld_s6,
    demap_hdr_s6,
    demap_flags_s6,
    demap_mod_s6,
    demap_valid_s6,
    demap_end_s6,
    demap_sp_s6,
    demap_sr_s6,
    demap_d0_s6,
    demap_d1_s6,
    demap_d2_s6,
    demap_sq_hh_s6,
    demap_sq_hl_s6,
    demap_sq_ll_s6,
    demap_vld,
    demap_hdr,
    demap_llr,
    demap_lock,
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

  // symbol and block sums from stage 6
  input wire demap_vld_s6;
  input wire [MCD_HDR_W-1:0] demap_hdr_s6;
  input wire [DEMAP_FLAGS_W-1:0] demap_flags_s6;
  input wire [MCD_MOD_W-1:0] demap_mod_s6;
  input wire demap_valid_s6;
  input wire demap_end_s6;
  input wire [DEMAP_SP_W-1:0] demap_sp_s6;
  input wire [DEMAP_SR_W-1:0] demap_sr_s6;
  input wire [DEMAP_D_W-1:0] demap_d0_s6;
  input wire [DEMAP_D_W-1:0] demap_d1_s6;
  input wire [DEMAP_D_W-1:0] demap_d2_s6;
  input wire [DEMAP_SR_W-1:0] demap_sq_hh_s6;
  input wire [DEMAP_SR_W-1:0] demap_sq_hl_s6;
  input wire [DEMAP_SR_W-1:0] demap_sq_ll_s6;

  // soft decisions
  output reg demap_vld;
  output reg [MCD_HDR_W-1:0] demap_hdr;
  output reg [MCD_LLR_WORD_W-1:0] demap_llr;
  output reg demap_lock;
  output reg demap_track;
  output reg demap_slip;

  // modulation error ratio
  output reg demap_mer_vld;
  output reg [MCD_CH_W-1:0] demap_mer_ch;
  output reg [MCD_MER_W-1:0] demap_mer;

  localparam integer N = NUM_CHANNELS;
  localparam integer AW = (N > 1) ? $clog2(N) : 1;
  localparam integer FLAGS_W = DEMAP_FLAGS_W;
  localparam integer W_W = DEMAP_D_W + DEMAP_SCALE_M_W + 1;
  localparam integer SQ_W = 2 * DEMAP_SR_W;
  localparam integer HALF_W = DEMAP_SR_W / 2;
  localparam integer L_W = 17;
  localparam integer PROD_W = 2 * DEMAP_SCALE_M_W;
  localparam integer MER_PROD_W = 31;
  localparam [5:0] SE_BASE = DEMAP_SCALE_E_BASE[5:0];
  localparam integer NARROW_W = MCD_LLR_W + 2;
  localparam signed [NARROW_W:0] LLR_ONE = 1;
  localparam signed [NARROW_W:0] LLR_MAX = {{(NARROW_W - 5) {1'b0}}, DEMAP_LLR_MAX[5:0]};
  localparam signed [8:0] SCALE_E_MAX = {3'd0, DEMAP_SCALE_E_MAX[5:0]};
  localparam signed [MER_PROD_W-1:0] MER_ROUND = 1 << (DEMAP_DB_SHIFT - 1);
  localparam signed [MER_PROD_W-1:0] MER_MAX = (1 << MCD_MER_W) - 1;

  function [DEMAP_LZ_W-1:0] lzc_sp;
    input [DEMAP_SP_W-1:0] value;
    integer b;
    reg found;
    begin
      lzc_sp = DEMAP_SP_W[DEMAP_LZ_W-1:0];
      found  = 1'b0;
      for (b = DEMAP_SP_W - 1; b >= 0; b = b - 1) begin
        if (value[b] && !found) begin
          lzc_sp = DEMAP_SP_W[DEMAP_LZ_W-1:0] - 1'b1 - b[DEMAP_LZ_W-1:0];
          found  = 1'b1;
        end
      end
    end
  endfunction

  function [DEMAP_LZ_W-1:0] lzc_sr;
    input [DEMAP_SR_W-1:0] value;
    integer b;
    reg found;
    begin
      lzc_sr = DEMAP_SR_W[DEMAP_LZ_W-1:0];
      found  = 1'b0;
      for (b = DEMAP_SR_W - 1; b >= 0; b = b - 1) begin
        if (value[b] && !found) begin
          lzc_sr = DEMAP_SR_W[DEMAP_LZ_W-1:0] - 1'b1 - b[DEMAP_LZ_W-1:0];
          found  = 1'b1;
        end
      end
    end
  endfunction

  // round by the scale shift and saturate to the symmetric 6-bit range. The shift
  // by se - 1 followed by (v + 1) >>> 1 equals (w + 2^(se-1)) >>> se. A shifted
  // value outside 8 bits always saturates, so the rounding adder is 9 bits wide.
  function [MCD_LLR_W-1:0] llr_round;
    input signed [W_W-1:0] value;
    input [DEMAP_SCALE_E_W-1:0] shift;
    reg [DEMAP_SCALE_E_W-1:0] pre_shift;
    reg signed [W_W-1:0] shifted;
    reg signed [NARROW_W:0] rounded;
    begin
      pre_shift = (shift == {DEMAP_SCALE_E_W{1'b0}}) ? {DEMAP_SCALE_E_W{1'b0}} :
          (shift > W_W[DEMAP_SCALE_E_W-1:0]) ? W_W[DEMAP_SCALE_E_W-1:0] : shift - 1'b1;
      shifted = value >>> pre_shift;
      if (shift == {DEMAP_SCALE_E_W{1'b0}}) begin
        rounded = {shifted[NARROW_W-1], shifted[NARROW_W-1:0]};
      end else begin
        rounded = ($signed({shifted[NARROW_W-1], shifted[NARROW_W-1:0]}) + LLR_ONE) >>> 1;
      end
      if ((shifted[W_W-1:NARROW_W-1] != {(W_W - NARROW_W + 1) {1'b0}}) &&
          (shifted[W_W-1:NARROW_W-1] != {(W_W - NARROW_W + 1) {1'b1}})) begin
        llr_round = shifted[W_W-1] ? -LLR_MAX[MCD_LLR_W-1:0] : LLR_MAX[MCD_LLR_W-1:0];
      end else if (rounded > LLR_MAX) begin
        llr_round = LLR_MAX[MCD_LLR_W-1:0];
      end else if (rounded < -LLR_MAX) begin
        llr_round = -LLR_MAX[MCD_LLR_W-1:0];
      end else begin
        llr_round = rounded[MCD_LLR_W-1:0];
      end
    end
  endfunction

  // stage 7, square of the amplitude sum, the outer partial squares do not overlap
  reg demap_vld_s7;
  reg demap_end_s7;
  reg [MCD_HDR_W-1:0] demap_hdr_s7;
  reg [FLAGS_W-1:0] demap_flags_s7;
  reg [MCD_MOD_W-1:0] demap_mod_s7;
  reg demap_valid_s7;
  reg [DEMAP_SP_W-1:0] demap_sp_s7;
  reg [DEMAP_SR_W-1:0] demap_sr_s7;
  // the square keeps its bits below the block division for the adder only
  /* verilator lint_off UNUSEDSIGNAL */
  reg [SQ_W-1:0] demap_sq_s7;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [DEMAP_D_W-1:0] demap_d0_s7;
  reg signed [DEMAP_D_W-1:0] demap_d1_s7;
  reg signed [DEMAP_D_W-1:0] demap_d2_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      demap_vld_s7 <= 1'b0;
      demap_end_s7 <= 1'b0;
    end else begin
      demap_vld_s7 <= demap_vld_s6;
      demap_end_s7 <= demap_end_s6;
    end
  end

  always @(posedge clk) begin
    demap_hdr_s7 <= demap_hdr_s6;
    demap_flags_s7 <= demap_flags_s6;
    demap_mod_s7 <= demap_mod_s6;
    demap_valid_s7 <= demap_valid_s6;
    demap_sp_s7 <= demap_sp_s6;
    demap_sr_s7 <= demap_sr_s6;
    demap_sq_s7 <= {demap_sq_hh_s6, demap_sq_ll_s6} +
        ({{SQ_W - 2 * HALF_W{1'b0}}, demap_sq_hl_s6} << (HALF_W + 1));
    demap_d0_s7 <= demap_d0_s6;
    demap_d1_s7 <= demap_d1_s6;
    demap_d2_s7 <= demap_d2_s6;
  end

  // stage 8, signal and error power
  wire [DEMAP_SP_W-1:0] demap_psig_s7 = demap_sq_s7[SQ_W-1:DEMAP_BLOCK_LOG2];
  wire signed [DEMAP_SP_W:0] demap_perr_raw_s7 = $signed(
      {1'b0, demap_sp_s7}
  ) - $signed(
      {1'b0, demap_psig_s7}
  );
  wire demap_perr_low_s7 = demap_perr_raw_s7 < $signed({{DEMAP_SP_W{1'b0}}, 1'b1});

  reg demap_vld_s8;
  reg demap_end_s8;
  reg [MCD_HDR_W-1:0] demap_hdr_s8;
  reg [FLAGS_W-1:0] demap_flags_s8;
  reg [MCD_MOD_W-1:0] demap_mod_s8;
  reg demap_valid_s8;
  reg [DEMAP_SR_W-1:0] demap_sr_s8;
  reg [DEMAP_SP_W-1:0] demap_psig_s8;
  reg [DEMAP_SP_W-1:0] demap_perr_s8;
  reg signed [DEMAP_D_W-1:0] demap_d0_s8;
  reg signed [DEMAP_D_W-1:0] demap_d1_s8;
  reg signed [DEMAP_D_W-1:0] demap_d2_s8;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      demap_vld_s8 <= 1'b0;
      demap_end_s8 <= 1'b0;
    end else begin
      demap_vld_s8 <= demap_vld_s7;
      demap_end_s8 <= demap_end_s7;
    end
  end

  always @(posedge clk) begin
    demap_hdr_s8 <= demap_hdr_s7;
    demap_flags_s8 <= demap_flags_s7;
    demap_mod_s8 <= demap_mod_s7;
    demap_valid_s8 <= demap_valid_s7;
    demap_sr_s8 <= demap_sr_s7;
    demap_psig_s8 <= demap_psig_s7;
    demap_perr_s8 <= demap_perr_low_s7 ? {{(DEMAP_SP_W - 1) {1'b0}}, 1'b1} :
        demap_perr_raw_s7[DEMAP_SP_W-1:0];
    demap_d0_s8 <= demap_d0_s7;
    demap_d1_s8 <= demap_d1_s7;
    demap_d2_s8 <= demap_d2_s7;
  end

  // stage 9, leading zero counts and normalization
  wire [DEMAP_LZ_W-1:0] demap_lz_sr_s8 = lzc_sr(demap_sr_s8);
  wire [DEMAP_LZ_W-1:0] demap_lz_sig_s8 = lzc_sp(demap_psig_s8);
  wire [DEMAP_LZ_W-1:0] demap_lz_err_s8 = lzc_sp(demap_perr_s8);

  // only the bits below the leading one are used as table index and mantissa
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DEMAP_SR_W-1:0] demap_sr_norm_s8 = demap_sr_s8 << demap_lz_sr_s8;
  wire [DEMAP_SP_W-1:0] demap_sig_norm_s8 = demap_psig_s8 << demap_lz_sig_s8;
  wire [DEMAP_SP_W-1:0] demap_err_norm_s8 = demap_perr_s8 << demap_lz_err_s8;
  /* verilator lint_on UNUSEDSIGNAL */

  reg demap_vld_s9;
  reg demap_end_s9;
  reg [MCD_HDR_W-1:0] demap_hdr_s9;
  reg [FLAGS_W-1:0] demap_flags_s9;
  reg [MCD_MOD_W-1:0] demap_mod_s9;
  reg demap_valid_s9;
  reg demap_sr_zero_s9;
  reg demap_sig_zero_s9;
  reg [DEMAP_SCALE_M_W-1:0] demap_sr_mant_s9;
  reg [DEMAP_TAB_ADDR_W-1:0] demap_sig_idx_s9;
  reg [DEMAP_TAB_ADDR_W-1:0] demap_err_idx_s9;
  reg [DEMAP_LZ_W-1:0] demap_lz_sr_s9;
  reg [DEMAP_LZ_W-1:0] demap_lz_sig_s9;
  reg [DEMAP_LZ_W-1:0] demap_lz_err_s9;
  reg signed [DEMAP_D_W-1:0] demap_d0_s9;
  reg signed [DEMAP_D_W-1:0] demap_d1_s9;
  reg signed [DEMAP_D_W-1:0] demap_d2_s9;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      demap_vld_s9 <= 1'b0;
      demap_end_s9 <= 1'b0;
    end else begin
      demap_vld_s9 <= demap_vld_s8;
      demap_end_s9 <= demap_end_s8;
    end
  end

  always @(posedge clk) begin
    demap_hdr_s9 <= demap_hdr_s8;
    demap_flags_s9 <= demap_flags_s8;
    demap_mod_s9 <= demap_mod_s8;
    demap_valid_s9 <= demap_valid_s8;
    demap_sr_zero_s9 <= demap_sr_s8 == {DEMAP_SR_W{1'b0}};
    demap_sig_zero_s9 <= demap_psig_s8 == {DEMAP_SP_W{1'b0}};
    demap_sr_mant_s9 <= demap_sr_norm_s8[DEMAP_SR_W-1-:DEMAP_SCALE_M_W];
    demap_sig_idx_s9 <= demap_sig_norm_s8[DEMAP_SP_W-2-:DEMAP_TAB_ADDR_W];
    demap_err_idx_s9 <= demap_err_norm_s8[DEMAP_SP_W-2-:DEMAP_TAB_ADDR_W];
    demap_lz_sr_s9 <= demap_lz_sr_s8;
    demap_lz_sig_s9 <= demap_lz_sig_s8;
    demap_lz_err_s9 <= demap_lz_err_s8;
    demap_d0_s9 <= demap_d0_s8;
    demap_d1_s9 <= demap_d1_s8;
    demap_d2_s9 <= demap_d2_s8;
  end

  // scale context
  wire [DEMAP_SCALE_W-1:0] demap_scale_rdata_s10;
  wire demap_scale_we_s13;
  wire [AW-1:0] demap_scale_waddr_s13;
  wire [DEMAP_SCALE_W-1:0] demap_scale_wdata_s13;

  mcd_ram_1r1w #(
      .DW(DEMAP_SCALE_W),
      .DEPTH(N)
  ) u_scale_ram (
      .clk(clk),
      .we(demap_scale_we_s13),
      .waddr(demap_scale_waddr_s13),
      .wdata(demap_scale_wdata_s13),
      .re(demap_vld_s9),
      .raddr(demap_hdr_s9[MCD_HDR_CH_LSB+:AW]),
      .rdata(demap_scale_rdata_s10)
  );

  // stage 10, scale read
  reg demap_vld_s10;
  reg demap_end_s10;
  reg [MCD_HDR_W-1:0] demap_hdr_s10;
  reg [FLAGS_W-1:0] demap_flags_s10;
  reg [MCD_MOD_W-1:0] demap_mod_s10;
  reg demap_valid_s10;
  reg demap_sr_zero_s10;
  reg demap_sig_zero_s10;
  reg [DEMAP_SCALE_M_W-1:0] demap_sr_mant_s10;
  reg [DEMAP_TAB_ADDR_W-1:0] demap_sig_idx_s10;
  reg [DEMAP_TAB_ADDR_W-1:0] demap_err_idx_s10;
  reg [DEMAP_LZ_W-1:0] demap_lz_sr_s10;
  reg [DEMAP_LZ_W-1:0] demap_lz_sig_s10;
  reg [DEMAP_LZ_W-1:0] demap_lz_err_s10;
  reg signed [DEMAP_D_W-1:0] demap_d0_s10;
  reg signed [DEMAP_D_W-1:0] demap_d1_s10;
  reg signed [DEMAP_D_W-1:0] demap_d2_s10;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      demap_vld_s10 <= 1'b0;
      demap_end_s10 <= 1'b0;
    end else begin
      demap_vld_s10 <= demap_vld_s9;
      demap_end_s10 <= demap_end_s9;
    end
  end

  always @(posedge clk) begin
    demap_hdr_s10 <= demap_hdr_s9;
    demap_flags_s10 <= demap_flags_s9;
    demap_mod_s10 <= demap_mod_s9;
    demap_valid_s10 <= demap_valid_s9;
    demap_sr_zero_s10 <= demap_sr_zero_s9;
    demap_sig_zero_s10 <= demap_sig_zero_s9;
    demap_sr_mant_s10 <= demap_sr_mant_s9;
    demap_sig_idx_s10 <= demap_sig_idx_s9;
    demap_err_idx_s10 <= demap_err_idx_s9;
    demap_lz_sr_s10 <= demap_lz_sr_s9;
    demap_lz_sig_s10 <= demap_lz_sig_s9;
    demap_lz_err_s10 <= demap_lz_err_s9;
    demap_d0_s10 <= demap_d0_s9;
    demap_d1_s10 <= demap_d1_s9;
    demap_d2_s10 <= demap_d2_s9;
  end

  // stage 11, tables and scaling
  wire [DEMAP_LOG_W-1:0] demap_log_sig_s10;
  wire [DEMAP_LOG_W-1:0] demap_log_err_s10;
  wire [DEMAP_SCALE_M_W-1:0] demap_recip_s10;

  mcd_demap_log_rom u_log_sig_rom (
      .addr(demap_sig_idx_s10),
      .data(demap_log_sig_s10)
  );

  mcd_demap_log_rom u_log_err_rom (
      .addr(demap_err_idx_s10),
      .data(demap_log_err_s10)
  );

  mcd_demap_recip_rom u_recip_rom (
      .addr(demap_err_idx_s10),
      .data(demap_recip_s10)
  );

  wire [L_W-DEMAP_LOG_W-1:0] demap_exp_sig_s10 = DEMAP_SP_W[L_W-DEMAP_LOG_W-1:0] - 1'b1 -
      {1'b0, demap_lz_sig_s10};
  wire [L_W-DEMAP_LOG_W-1:0] demap_exp_err_s10 = DEMAP_SP_W[L_W-DEMAP_LOG_W-1:0] - 1'b1 -
      {1'b0, demap_lz_err_s10};
  wire [L_W-1:0] demap_l_sig_s10 = {demap_exp_sig_s10, demap_log_sig_s10};
  wire [L_W-1:0] demap_l_err_s10 = {demap_exp_err_s10, demap_log_err_s10};

  wire [DEMAP_SCALE_M_W-1:0] demap_sm_s10 = demap_valid_s10 ?
      demap_scale_rdata_s10[DEMAP_SCALE_M_W-1:0] : DEMAP_SCALE_M_DEFAULT;
  wire [DEMAP_SCALE_E_W-1:0] demap_se_s10 = demap_valid_s10 ?
      demap_scale_rdata_s10[DEMAP_SCALE_W-1:DEMAP_SCALE_M_W] : DEMAP_SCALE_E_DEFAULT;
  wire signed [DEMAP_SCALE_M_W:0] demap_sm_signed_s10 = {1'b0, demap_sm_s10};

  reg demap_vld_s11;
  reg demap_end_s11;
  reg [MCD_HDR_W-1:0] demap_hdr_s11;
  reg [FLAGS_W-1:0] demap_flags_s11;
  reg [MCD_MOD_W-1:0] demap_mod_s11;
  reg [DEMAP_SCALE_E_W-1:0] demap_se_s11;
  reg signed [W_W-1:0] demap_w0_s11;
  reg signed [W_W-1:0] demap_w1_s11;
  reg signed [W_W-1:0] demap_w2_s11;
  reg demap_sr_zero_s11;
  reg demap_sig_zero_s11;
  reg [DEMAP_SCALE_M_W-1:0] demap_sr_mant_s11;
  reg [DEMAP_SCALE_M_W-1:0] demap_recip_s11;
  reg [DEMAP_LZ_W-1:0] demap_lz_sr_s11;
  reg [DEMAP_LZ_W-1:0] demap_lz_err_s11;
  reg [L_W-1:0] demap_l_sig_s11;
  reg [L_W-1:0] demap_l_err_s11;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      demap_vld_s11 <= 1'b0;
      demap_end_s11 <= 1'b0;
    end else begin
      demap_vld_s11 <= demap_vld_s10;
      demap_end_s11 <= demap_end_s10;
    end
  end

  always @(posedge clk) begin
    demap_hdr_s11 <= demap_hdr_s10;
    demap_flags_s11 <= demap_flags_s10;
    demap_mod_s11 <= demap_mod_s10;
    demap_se_s11 <= demap_se_s10;
    demap_w0_s11 <= demap_d0_s10 * demap_sm_signed_s10;
    demap_w1_s11 <= demap_d1_s10 * demap_sm_signed_s10;
    demap_w2_s11 <= demap_d2_s10 * demap_sm_signed_s10;
    demap_sr_zero_s11 <= demap_sr_zero_s10;
    demap_sig_zero_s11 <= demap_sig_zero_s10;
    demap_sr_mant_s11 <= demap_sr_mant_s10;
    demap_recip_s11 <= demap_recip_s10;
    demap_lz_sr_s11 <= demap_lz_sr_s10;
    demap_lz_err_s11 <= demap_lz_err_s10;
    demap_l_sig_s11 <= demap_l_sig_s10;
    demap_l_err_s11 <= demap_l_err_s10;
  end

  // stage 12, llr rounding and the output item
  wire [MCD_LLR_W-1:0] demap_llr0_s11 = llr_round(demap_w0_s11, demap_se_s11);
  wire [MCD_LLR_W-1:0] demap_llr1_s11 = (demap_mod_s11 == MCD_MOD_BPSK) ? {MCD_LLR_W{1'b0}} :
      llr_round(
      demap_w1_s11, demap_se_s11
  );
  wire [MCD_LLR_W-1:0] demap_llr2_s11 =
      ((demap_mod_s11 == MCD_MOD_BPSK) || (demap_mod_s11 == MCD_MOD_QPSK)) ? {MCD_LLR_W{1'b0}} :
      llr_round(
      demap_w2_s11, demap_se_s11
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      demap_vld <= 1'b0;
    end else begin
      demap_vld <= demap_vld_s11;
    end
  end

  always @(posedge clk) begin
    demap_hdr   <= demap_hdr_s11;
    demap_llr   <= {demap_llr2_s11, demap_llr1_s11, demap_llr0_s11};
    demap_lock  <= demap_flags_s11[0];
    demap_track <= demap_flags_s11[1];
    demap_slip  <= demap_flags_s11[2];
  end

  reg demap_end_s12;
  reg [MCD_CH_W-1:0] demap_ch_s12;
  reg demap_sr_zero_s12;
  reg demap_sig_zero_s12;
  reg [PROD_W-1:0] demap_prod_s12;
  reg [DEMAP_LZ_W-1:0] demap_lz_sr_s12;
  reg [DEMAP_LZ_W-1:0] demap_lz_err_s12;
  reg signed [L_W:0] demap_delta_s12;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      demap_end_s12 <= 1'b0;
    end else begin
      demap_end_s12 <= demap_end_s11;
    end
  end

  always @(posedge clk) begin
    demap_ch_s12 <= demap_hdr_s11[MCD_HDR_CH_LSB+:MCD_CH_W];
    demap_sr_zero_s12 <= demap_sr_zero_s11;
    demap_sig_zero_s12 <= demap_sig_zero_s11;
    demap_prod_s12 <= demap_sr_mant_s11 * demap_recip_s11;
    demap_lz_sr_s12 <= demap_lz_sr_s11;
    demap_lz_err_s12 <= demap_lz_err_s11;
    demap_delta_s12 <= $signed({1'b0, demap_l_sig_s11}) - $signed({1'b0, demap_l_err_s11});
  end

  // stage 13, scale normalization and db conversion
  wire [DEMAP_SCALE_M_W-1:0] demap_sm_raw_s12 = demap_prod_s12[PROD_W-1] ?
      demap_prod_s12[PROD_W-1-:DEMAP_SCALE_M_W] : demap_prod_s12[PROD_W-2-:DEMAP_SCALE_M_W];
  wire signed [8:0] demap_se_raw_s12 = $signed(
      {3'b000, (demap_prod_s12[PROD_W-1] ? SE_BASE : SE_BASE + 1'b1)}
  ) - $signed(
      {3'b000, demap_lz_err_s12}
  ) + $signed(
      {3'b000, demap_lz_sr_s12}
  );

  reg [DEMAP_SCALE_M_W-1:0] demap_sm_new_s12;
  reg [DEMAP_SCALE_E_W-1:0] demap_se_new_s12;

  always @(*) begin
    if (demap_sr_zero_s12) begin
      demap_sm_new_s12 = {DEMAP_SCALE_M_W{1'b0}};
      demap_se_new_s12 = {DEMAP_SCALE_E_W{1'b0}};
    end else if (demap_se_raw_s12 < 0) begin
      demap_sm_new_s12 = {DEMAP_SCALE_M_W{1'b1}};
      demap_se_new_s12 = {DEMAP_SCALE_E_W{1'b0}};
    end else if (demap_se_raw_s12 > SCALE_E_MAX) begin
      demap_sm_new_s12 = demap_sm_raw_s12;
      demap_se_new_s12 = DEMAP_SCALE_E_MAX[DEMAP_SCALE_E_W-1:0];
    end else begin
      demap_sm_new_s12 = demap_sm_raw_s12;
      demap_se_new_s12 = demap_se_raw_s12[DEMAP_SCALE_E_W-1:0];
    end
  end

  reg demap_end_s13;
  reg [MCD_CH_W-1:0] demap_ch_s13;
  reg demap_sig_zero_s13;
  reg [DEMAP_SCALE_M_W-1:0] demap_sm_new_s13;
  reg [DEMAP_SCALE_E_W-1:0] demap_se_new_s13;
  reg signed [MER_PROD_W-1:0] demap_mer_prod_s13;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      demap_end_s13 <= 1'b0;
    end else begin
      demap_end_s13 <= demap_end_s12;
    end
  end

  // octaves to db
  wire [MER_PROD_W-1:0] demap_mer_prod_s12;

  mcd_demap_cmul #(
      .IW(L_W + 1),
      .OW(MER_PROD_W),
      .K(DEMAP_DB_NUM),
      .SIGNED(1)
  ) u_cmul_mer_prod_s12 (
      .cmul_in (demap_delta_s12),
      .cmul_out(demap_mer_prod_s12)
  );

  always @(posedge clk) begin
    demap_ch_s13 <= demap_ch_s12;
    demap_sig_zero_s13 <= demap_sig_zero_s12;
    demap_sm_new_s13 <= demap_sm_new_s12;
    demap_se_new_s13 <= demap_se_new_s12;
    demap_mer_prod_s13 <= demap_mer_prod_s12;
  end

  // stage 14, mer rounding and scale write
  assign demap_scale_we_s13 = demap_end_s13;
  assign demap_scale_waddr_s13 = demap_ch_s13[AW-1:0];
  assign demap_scale_wdata_s13 = {demap_se_new_s13, demap_sm_new_s13};

  wire signed [MER_PROD_W-1:0] demap_mer_full_s13 = (demap_mer_prod_s13 + MER_ROUND) >>>
      DEMAP_DB_SHIFT;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      demap_mer_vld <= 1'b0;
    end else begin
      demap_mer_vld <= demap_end_s13;
    end
  end

  always @(posedge clk) begin
    demap_mer_ch <= demap_ch_s13;
    if (demap_sig_zero_s13 || demap_mer_full_s13 < 0) begin
      demap_mer <= {MCD_MER_W{1'b0}};
    end else if (demap_mer_full_s13 > MER_MAX) begin
      demap_mer <= {MCD_MER_W{1'b1}};
    end else begin
      demap_mer <= demap_mer_full_s13[MCD_MER_W-1:0];
    end
  end

endmodule
