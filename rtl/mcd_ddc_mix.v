module mcd_ddc_mix #(
    parameter integer IN_W  = 16,
    parameter integer NCO_W = 16,
    parameter integer OUT_W = 17
) (
    clk,
    mix_in_i,
    mix_in_q,
    mix_cos,
    mix_sin,
    mix_out_i,
    mix_out_q
);

  `include "mcd_defs.vh"
  `include "mcd_ddc_defs.vh"

  input wire clk;

  input wire [IN_W-1:0] mix_in_i;
  input wire [IN_W-1:0] mix_in_q;
  input wire [NCO_W-1:0] mix_cos;
  input wire [NCO_W-1:0] mix_sin;

  output reg [OUT_W-1:0] mix_out_i;
  output reg [OUT_W-1:0] mix_out_q;

  localparam signed [MCD_DDC_PROD_W-1:0] ROUND_HALF = 1 <<< (MCD_DDC_MIX_SHIFT - 1);

  // stage 1, pre-adds of the three-multiplier product
  reg signed [IN_W-1:0] mix_i_s1;
  reg signed [IN_W-1:0] mix_q_s1;
  reg signed [NCO_W-1:0] mix_cos_s1;
  reg signed [IN_W:0] mix_iq_s1;
  reg signed [NCO_W:0] mix_spc_s1;
  reg signed [NCO_W:0] mix_cms_s1;

  always @(posedge clk) begin
    mix_i_s1   <= mix_in_i;
    mix_q_s1   <= mix_in_q;
    mix_cos_s1 <= mix_cos;
    mix_iq_s1  <= $signed(mix_in_i) + $signed(mix_in_q);
    mix_spc_s1 <= $signed(mix_sin) + $signed(mix_cos);
    mix_cms_s1 <= $signed(mix_cos) - $signed(mix_sin);
  end

  // stage 2, products
  reg signed [MCD_DDC_PROD_W-1:0] mix_k1_s2;
  reg signed [MCD_DDC_PROD_W-1:0] mix_k2_s2;
  reg signed [MCD_DDC_PROD_W-1:0] mix_k3_s2;

  wire [MCD_DDC_PROD_W-1:0] mix_k1;
  wire [MCD_DDC_PROD_W-1:0] mix_k2;
  wire [MCD_DDC_PROD_W-1:0] mix_k3;

  mcd_mul_booth #(
      .A_W  (IN_W + 1),
      .B_W  (NCO_W),
      .OUT_W(MCD_DDC_PROD_W)
  ) u_mul_k1 (
      .a   (mix_iq_s1),
      .b   (mix_cos_s1),
      .prod(mix_k1)
  );

  mcd_mul_booth #(
      .A_W  (NCO_W + 1),
      .B_W  (IN_W),
      .OUT_W(MCD_DDC_PROD_W)
  ) u_mul_k2 (
      .a   (mix_spc_s1),
      .b   (mix_i_s1),
      .prod(mix_k2)
  );

  mcd_mul_booth #(
      .A_W  (NCO_W + 1),
      .B_W  (IN_W),
      .OUT_W(MCD_DDC_PROD_W)
  ) u_mul_k3 (
      .a   (mix_cms_s1),
      .b   (mix_q_s1),
      .prod(mix_k3)
  );

  always @(posedge clk) begin
    mix_k1_s2 <= mix_k1;
    mix_k2_s2 <= mix_k2;
    mix_k3_s2 <= mix_k3;
  end

  // stage 3, I c + Q s and Q c - I s, rounded
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [MCD_DDC_PROD_W-1:0] mix_re_s2 = mix_k1_s2 - mix_k3_s2 + ROUND_HALF;
  wire signed [MCD_DDC_PROD_W-1:0] mix_im_s2 = mix_k1_s2 - mix_k2_s2 + ROUND_HALF;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    mix_out_i <= mix_re_s2[MCD_DDC_MIX_SHIFT+:OUT_W];
    mix_out_q <= mix_im_s2[MCD_DDC_MIX_SHIFT+:OUT_W];
  end

endmodule
