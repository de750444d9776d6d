module mcd_eq_grad (
    input wire clk,

    input wire [ 31:0] grad_err_s4,
    input wire [  4:0] grad_shift_s4,
    input wire [351:0] grad_reg_s4,

    output reg [384:0] grad_i_s7,
    output reg [384:0] grad_q_s7,
    output reg [  4:0] grad_shift_s7
);

  `include "mcd_eq_defs.vh"

  localparam integer XW = MCD_EQ_XW;
  localparam integer CX_W = 2 * XW;
  localparam integer PRE_W = XW + 1;
  localparam integer PROD_W = XW + PRE_W;
  localparam integer GW = MCD_EQ_GRAD_W;

  // error operands, e = e_i + j e_q
  wire [XW-1:0] grad_err_i_s4 = grad_err_s4[0+:XW];
  wire [XW-1:0] grad_err_q_s4 = grad_err_s4[XW+:XW];
  wire [PRE_W-1:0] grad_err_diff_s4 = $signed(grad_err_q_s4) - $signed(grad_err_i_s4);
  wire [PRE_W-1:0] grad_err_sum_s4 = $signed(grad_err_i_s4) + $signed(grad_err_q_s4);

  reg [XW-1:0] grad_err_i_s5;
  reg [PRE_W-1:0] grad_err_diff_s5;
  reg [PRE_W-1:0] grad_err_sum_s5;
  reg [MCD_EQ_SHIFT_W-1:0] grad_shift_s5;
  reg [MCD_EQ_SHIFT_W-1:0] grad_shift_s6;

  always @(posedge clk) begin
    grad_err_i_s5 <= grad_err_i_s4;
    grad_err_diff_s5 <= grad_err_diff_s4;
    grad_err_sum_s5 <= grad_err_sum_s4;
    grad_shift_s5 <= grad_shift_s4;
    grad_shift_s6 <= grad_shift_s5;
    grad_shift_s7 <= grad_shift_s6;
  end

  // rounding constant of the tap step
  wire [GW-1:0] grad_half_s6 = {{(GW - 1) {1'b0}}, 1'b1} << (grad_shift_s6 - 1'b1);

  // e conj(r) with three products per tap
  genvar tp;
  generate
    for (tp = 0; tp < MCD_EQ_TAPS; tp = tp + 1) begin : g_tap
      wire [XW-1:0] grad_reg_i_s4 = grad_reg_s4[tp*CX_W+:XW];
      wire [XW-1:0] grad_reg_q_s4 = grad_reg_s4[tp*CX_W+XW+:XW];
      wire [PRE_W-1:0] grad_reg_diff_s4 = $signed(grad_reg_i_s4) - $signed(grad_reg_q_s4);
      reg [XW-1:0] grad_reg_i_s5;
      reg [XW-1:0] grad_reg_q_s5;
      reg [PRE_W-1:0] grad_reg_diff_s5;

      always @(posedge clk) begin
        grad_reg_i_s5 <= grad_reg_i_s4;
        grad_reg_q_s5 <= grad_reg_q_s4;
        grad_reg_diff_s5 <= grad_reg_diff_s4;
      end

      reg signed [PROD_W-1:0] grad_k1_s6;
      reg signed [PROD_W-1:0] grad_k2_s6;
      reg signed [PROD_W-1:0] grad_k3_s6;

      always @(posedge clk) begin
        grad_k1_s6 <= $signed(grad_err_i_s5) * $signed(grad_reg_diff_s5);
        grad_k2_s6 <= $signed(grad_reg_i_s5) * $signed(grad_err_diff_s5);
        grad_k3_s6 <= $signed(grad_reg_q_s5) * $signed(grad_err_sum_s5);
      end

      wire signed [GW-1:0] grad_k1_ext_s6 = {{(GW - PROD_W) {grad_k1_s6[PROD_W-1]}}, grad_k1_s6};
      wire signed [GW-1:0] grad_k2_ext_s6 = {{(GW - PROD_W) {grad_k2_s6[PROD_W-1]}}, grad_k2_s6};
      wire signed [GW-1:0] grad_k3_ext_s6 = {{(GW - PROD_W) {grad_k3_s6[PROD_W-1]}}, grad_k3_s6};

      always @(posedge clk) begin
        grad_i_s7[tp*GW+:GW] <= grad_k1_ext_s6 + grad_k3_ext_s6 + grad_half_s6;
        grad_q_s7[tp*GW+:GW] <= grad_k1_ext_s6 + grad_k2_ext_s6 + grad_half_s6;
      end
    end
  endgenerate

endmodule
