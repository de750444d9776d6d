module mcd_eq_grad #(
    parameter integer LANES = 6,
    parameter integer VW = 9,
    parameter integer ZW = 24,
    parameter integer UPD_W = 13
) (
    clk,
    grad_upd_s7,
    grad_reg_s7,
    grad_step2_i_s8,
    grad_step2_q_s8
);

  `include "mcd_eq_defs.vh"

  input wire clk;

  input wire [UPD_W-1:0] grad_upd_s7;
  input wire [LANES*2*VW-1:0] grad_reg_s7;

  output wire [LANES*ZW-1:0] grad_step2_i_s8;
  output wire [LANES*ZW-1:0] grad_step2_q_s8;

  localparam integer CX_W = 2 * VW;
  localparam integer QW = MCD_EQ_QW;
  localparam integer LW = MCD_EQ_QLEVEL_W;
  localparam integer SHIFT_W = MCD_EQ_SHIFT_W;
  localparam integer SW = VW + 1;
  localparam integer XW = SW + MCD_EQ_QLEVELS;
  localparam integer PAD = MCD_EQ_QPOW_BASE + MCD_EQ_QLEVELS - MCD_EQ_STEP_BIAS + 1;
  localparam integer J_BASE = PAD - 1 - MCD_EQ_QPOW_BASE;

  // error code fields
  wire [LW-1:0] grad_level_i_s7 = grad_upd_s7[0+:LW];
  wire [LW-1:0] grad_level_q_s7 = grad_upd_s7[QW+:LW];
  wire grad_neg_i_s7 = grad_upd_s7[QW-1];
  wire grad_neg_q_s7 = grad_upd_s7[2*QW-1];
  wire [SHIFT_W-1:0] grad_shift_s7 = grad_upd_s7[MCD_EQ_PEND_SHIFT_LSB+:SHIFT_W];
  wire grad_on_i_s7 = grad_level_i_s7 != {LW{1'b0}};
  wire grad_on_q_s7 = grad_level_q_s7 != {LW{1'b0}};

  // The two error parts are powers of two, so each sum is taken at the
  // smaller level with the other term moved up by the level difference, and
  // one shift then applies the smaller level and the step together.
  wire grad_i_big_s7 = grad_level_i_s7 >= grad_level_q_s7;
  wire [LW-1:0] grad_diff_s7 = (grad_on_i_s7 && grad_on_q_s7) ?
      (grad_i_big_s7 ? grad_level_i_s7 - grad_level_q_s7 : grad_level_q_s7 - grad_level_i_s7) :
      {LW{1'b0}};
  wire [LW-1:0] grad_low_s7 = !grad_on_i_s7 ? grad_level_q_s7 : !grad_on_q_s7 ? grad_level_i_s7 :
      (grad_i_big_s7 ? grad_level_q_s7 : grad_level_i_s7);
  wire [SHIFT_W:0] grad_right_s7 = J_BASE[SHIFT_W:0] + {1'b0, grad_shift_s7} - {{(SHIFT_W + 1 - LW) {1'b0}}, grad_low_s7};

  reg [SHIFT_W:0] grad_right_s8;

  always @(posedge clk) begin
    grad_right_s8 <= grad_right_s7;
  end

  function signed [XW-1:0] place;
    input signed [SW-1:0] value;
    input [LW-1:0] shift;
    begin
      place = $signed({{(XW - SW) {value[SW-1]}}, value}) <<< shift;
    end
  endfunction

  genvar ln;
  generate
    for (ln = 0; ln < LANES; ln = ln + 1) begin : g_lane
      wire [VW-1:0] grad_v_i_s7 = grad_reg_s7[ln*CX_W+:VW];
      wire [VW-1:0] grad_v_q_s7 = grad_reg_s7[ln*CX_W+VW+:VW];
      wire signed [SW-1:0] grad_u_i_s7 = {grad_v_i_s7[VW-1], grad_v_i_s7};
      wire signed [SW-1:0] grad_u_q_s7 = {grad_v_q_s7[VW-1], grad_v_q_s7};
      wire signed [SW-1:0] grad_zero = {SW{1'b0}};

      // e_i u_i + e_q u_q and e_q u_i - e_i u_q, each term signed by its error part
      wire signed [SW-1:0] grad_ii_s7 = !grad_on_i_s7 ? grad_zero :
          (grad_neg_i_s7 ? -grad_u_i_s7 : grad_u_i_s7);
      wire signed [SW-1:0] grad_qq_s7 = !grad_on_q_s7 ? grad_zero :
          (grad_neg_q_s7 ? -grad_u_q_s7 : grad_u_q_s7);
      wire signed [SW-1:0] grad_qi_s7 = !grad_on_q_s7 ? grad_zero :
          (grad_neg_q_s7 ? -grad_u_i_s7 : grad_u_i_s7);
      wire signed [SW-1:0] grad_iq_s7 = !grad_on_i_s7 ? grad_zero :
          (grad_neg_i_s7 ? grad_u_q_s7 : -grad_u_q_s7);

      wire signed [SW-1:0] grad_big_i_s7 = grad_i_big_s7 ? grad_ii_s7 : grad_qq_s7;
      wire signed [SW-1:0] grad_small_i_s7 = grad_i_big_s7 ? grad_qq_s7 : grad_ii_s7;
      wire signed [SW-1:0] grad_big_q_s7 = grad_i_big_s7 ? grad_iq_s7 : grad_qi_s7;
      wire signed [SW-1:0] grad_small_q_s7 = grad_i_big_s7 ? grad_qi_s7 : grad_iq_s7;
      reg signed [XW-1:0] grad_x_i_s8;
      reg signed [XW-1:0] grad_x_q_s8;

      always @(posedge clk) begin
        grad_x_i_s8 <= place(grad_big_i_s7, grad_diff_s7) + place(grad_small_i_s7, {LW{1'b0}});
        grad_x_q_s8 <= place(grad_big_q_s7, grad_diff_s7) + place(grad_small_q_s7, {LW{1'b0}});
      end

      // twice the step, rounded by the tap adder, the upper bits repeat the sign
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [XW+PAD-1:0] grad_wide_i_s8 = $signed(
          {grad_x_i_s8, {PAD{1'b0}}}
      ) >>> grad_right_s8;
      wire signed [XW+PAD-1:0] grad_wide_q_s8 = $signed(
          {grad_x_q_s8, {PAD{1'b0}}}
      ) >>> grad_right_s8;
      /* verilator lint_on UNUSEDSIGNAL */

      assign grad_step2_i_s8[ln*ZW+:ZW] = grad_wide_i_s8[ZW-1:0];
      assign grad_step2_q_s8[ln*ZW+:ZW] = grad_wide_q_s8[ZW-1:0];
    end
  endgenerate

endmodule
