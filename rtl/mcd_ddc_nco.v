module mcd_ddc_nco #(
    parameter integer PHASE_W = 17,
    parameter integer NCO_W   = 16
) (
    clk,
    nco_phase,
    nco_cos,
    nco_sin
);

  `include "mcd_defs.vh"
  `include "mcd_ddc_defs.vh"

  input wire clk;

  input wire [PHASE_W-1:0] nco_phase;

  output reg [NCO_W-1:0] nco_cos;
  output reg [NCO_W-1:0] nco_sin;

  localparam integer GPROD_W = MCD_DDC_OFFSET_W + MCD_DDC_TAYLOR_K_W;

  // stage 1, table read and phase offset from the interval centre
  wire [1:0] nco_quad_s1 = nco_phase[PHASE_W-1-:2];
  wire [MCD_DDC_ADDR_W-1:0] nco_addr_s1 = nco_phase[MCD_DDC_FRAC_W+:MCD_DDC_ADDR_W];
  wire [MCD_DDC_FRAC_W-1:0] nco_frac_s1 = nco_phase[MCD_DDC_FRAC_W-1:0];
  wire nco_upper_s1 = nco_addr_s1[MCD_DDC_ADDR_W-1];
  wire [MCD_DDC_ROM_AW-1:0] nco_word_s1 =
      nco_upper_s1 ? ~nco_addr_s1[MCD_DDC_ROM_AW-1:0] : nco_addr_s1[MCD_DDC_ROM_AW-1:0];
  wire [MCD_DDC_ROM_DW-1:0] nco_low_s1;
  wire [MCD_DDC_ROM_DW-1:0] nco_high_s1;

  mcd_ddc_sin_rom u_rom (
      .addr(nco_word_s1),
      .data_low(nco_low_s1),
      .data_high(nco_high_s1)
  );

  // 2 f + 1 - 256, the odd offset from the centre of the table interval
  wire signed [MCD_DDC_OFFSET_W-1:0] nco_offset_s1 = {
    ~nco_frac_s1[MCD_DDC_FRAC_W-1], nco_frac_s1[MCD_DDC_FRAC_W-2:0], 1'b1
  };
  // offset times 804 = 512 + 256 + 32 + 4
  wire signed [GPROD_W-1:0] nco_offset_x_s1 = {
    {(GPROD_W - MCD_DDC_OFFSET_W) {nco_offset_s1[MCD_DDC_OFFSET_W-1]}}, nco_offset_s1
  };
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [GPROD_W-1:0] nco_gprod_s1 =
      (nco_offset_x_s1 <<< 9) + (nco_offset_x_s1 <<< 8) + (nco_offset_x_s1 <<< 5) + (nco_offset_x_s1 <<< 2);
  /* verilator lint_on UNUSEDSIGNAL */

  reg [1:0] nco_quad_s2;
  reg [MCD_DDC_ROM_DW-1:0] nco_sa_s2;
  reg [MCD_DDC_ROM_DW-1:0] nco_sb_s2;
  reg signed [MCD_DDC_DELTA_W-1:0] nco_delta_s2;

  always @(posedge clk) begin
    nco_quad_s2  <= nco_quad_s1;
    nco_sa_s2    <= nco_upper_s1 ? nco_high_s1 : nco_low_s1;
    nco_sb_s2    <= nco_upper_s1 ? nco_low_s1 : nco_high_s1;
    nco_delta_s2 <= nco_gprod_s1[MCD_DDC_TAYLOR_SHIFT+:MCD_DDC_DELTA_W];
  end

  // stage 2, taylor products
  wire signed [MCD_DDC_SLOPE_W:0] nco_slope_sin_s2 = {
    1'b0, nco_sb_s2[MCD_DDC_SLOPE_LSB+:MCD_DDC_SLOPE_W]
  };
  wire signed [MCD_DDC_SLOPE_W:0] nco_slope_cos_s2 = {
    1'b0, nco_sa_s2[MCD_DDC_SLOPE_LSB+:MCD_DDC_SLOPE_W]
  };

  wire [MCD_DDC_CORR_W-1:0] nco_psin_s2;
  wire [MCD_DDC_CORR_W-1:0] nco_pcos_s2;

  mcd_mul_booth #(
      .A_W  (MCD_DDC_SLOPE_W + 1),
      .B_W  (MCD_DDC_DELTA_W),
      .OUT_W(MCD_DDC_CORR_W)
  ) u_mul_sin (
      .a   (nco_slope_sin_s2),
      .b   (nco_delta_s2),
      .prod(nco_psin_s2)
  );

  mcd_mul_booth #(
      .A_W  (MCD_DDC_SLOPE_W + 1),
      .B_W  (MCD_DDC_DELTA_W),
      .OUT_W(MCD_DDC_CORR_W)
  ) u_mul_cos (
      .a   (nco_slope_cos_s2),
      .b   (nco_delta_s2),
      .prod(nco_pcos_s2)
  );

  reg [1:0] nco_quad_s3;
  reg [MCD_DDC_ROM_DW-1:0] nco_sa_s3;
  reg [MCD_DDC_ROM_DW-1:0] nco_sb_s3;
  reg signed [MCD_DDC_CORR_W-1:0] nco_psin_s3;
  reg signed [MCD_DDC_CORR_W-1:0] nco_pcos_s3;

  always @(posedge clk) begin
    nco_quad_s3 <= nco_quad_s2;
    nco_sa_s3   <= nco_sa_s2;
    nco_sb_s3   <= nco_sb_s2;
    nco_psin_s3 <= nco_psin_s2;
    nco_pcos_s3 <= nco_pcos_s2;
  end

  // stage 3, correction and quadrant. The rounding constant sits below the
  // table value, and the cosine subtracts with an inverted operand, so that
  // each part takes a single add ahead of the quadrant negation.
  localparam integer SUM_W = 1 + MCD_DDC_ROM_DW + MCD_DDC_CORR_SHIFT;
  localparam integer EXT_W = SUM_W - MCD_DDC_CORR_W;
  localparam [MCD_DDC_CORR_SHIFT-1:0] ROUND_HALF = {1'b1, {(MCD_DDC_CORR_SHIFT - 1) {1'b0}}};

  wire [SUM_W-1:0] nco_psin_x_s3 = {{EXT_W{nco_psin_s3[MCD_DDC_CORR_W-1]}}, nco_psin_s3};
  wire [SUM_W-1:0] nco_pcos_x_s3 = {{EXT_W{nco_pcos_s3[MCD_DDC_CORR_W-1]}}, nco_pcos_s3};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SUM_W-1:0] nco_sum_sin_s3 = {1'b0, nco_sa_s3, ROUND_HALF} + nco_psin_x_s3;
  wire [SUM_W-1:0] nco_sum_cos_s3 = {1'b0, nco_sb_s3, ROUND_HALF} + ~nco_pcos_x_s3;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [NCO_W-1:0] nco_xs_s3 = nco_sum_sin_s3[SUM_W-1-:NCO_W];
  wire signed [NCO_W-1:0] nco_xc_s3 = nco_sum_cos_s3[SUM_W-1-:NCO_W];

  always @(posedge clk) begin
    case (nco_quad_s3)
      2'd0: begin
        nco_cos <= nco_xc_s3;
        nco_sin <= nco_xs_s3;
      end
      2'd1: begin
        nco_cos <= -nco_xs_s3;
        nco_sin <= nco_xc_s3;
      end
      2'd2: begin
        nco_cos <= -nco_xc_s3;
        nco_sin <= -nco_xs_s3;
      end
      default: begin
        nco_cos <= nco_xs_s3;
        nco_sin <= -nco_xc_s3;
      end
    endcase
  end

endmodule
