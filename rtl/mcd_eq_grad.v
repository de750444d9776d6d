module mcd_eq_grad #(
    parameter integer LANES = 6,
    parameter integer VW = 9,
    parameter integer GW = 23,
    parameter integer UPD_W = 13
) (
    input wire clk,

    input wire [     UPD_W-1:0] grad_upd_s7,
    input wire [LANES*2*VW-1:0] grad_reg_s7,

    output wire [LANES*GW-1:0] grad_delta_i_s8,
    output wire [LANES*GW-1:0] grad_delta_q_s8
);

  `include "mcd_eq_defs.vh"

  localparam integer CX_W = 2 * VW;
  localparam integer QW = MCD_EQ_QW;
  localparam integer SHIFT_W = MCD_EQ_SHIFT_W;
  localparam integer TERM_W = GW - 1;

  // power-of-two error part times a sample: a negate and a shift
  function signed [TERM_W-1:0] term;
    input [QW-1:0] code;
    input negate;
    input [VW-1:0] sample;
    reg signed [VW:0] signed_sample;
    reg [MCD_EQ_QLEVEL_W-1:0] level;
    begin
      level = code[MCD_EQ_QLEVEL_W-1:0];
      signed_sample = (code[QW-1] ^ negate) ? -$signed({sample[VW-1], sample}) :
          $signed({sample[VW-1], sample});
      if (level == {MCD_EQ_QLEVEL_W{1'b0}}) begin
        term = {TERM_W{1'b0}};
      end else begin
        term = ($signed({{(TERM_W - VW - 1) {signed_sample[VW]}}, signed_sample}) <<<
                MCD_EQ_QPOW_BASE) <<< level;
      end
    end
  endfunction

  wire [QW-1:0] grad_code_i_s7 = grad_upd_s7[0+:QW];
  wire [QW-1:0] grad_code_q_s7 = grad_upd_s7[QW+:QW];
  wire [SHIFT_W-1:0] grad_shift_s7 = grad_upd_s7[MCD_EQ_PEND_SHIFT_LSB+:SHIFT_W];

  // rounding constant of the tap step
  wire signed [GW-1:0] grad_half_s7 = $signed({{(GW - 1) {1'b0}}, 1'b1} << (grad_shift_s7 - 1'b1));

  reg [SHIFT_W-1:0] grad_shift_s8;

  // an update always shifts by at least the step bias, so the constant part
  // is taken apart and the shifter needs one level less
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SHIFT_W-1:0] grad_step_full_s8 = grad_shift_s8 - MCD_EQ_STEP_BIAS[SHIFT_W-1:0];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [MCD_EQ_STEP_W-1:0] grad_step_s8 = grad_step_full_s8[MCD_EQ_STEP_W-1:0];

  always @(posedge clk) begin
    grad_shift_s8 <= grad_shift_s7;
  end

  // e conj(u) from four signed shifts per lane, summed with the rounding
  // constant before the register and shifted after it
  genvar ln;
  generate
    for (ln = 0; ln < LANES; ln = ln + 1) begin : g_lane
      wire [VW-1:0] grad_u_i_s7 = grad_reg_s7[ln*CX_W+:VW];
      wire [VW-1:0] grad_u_q_s7 = grad_reg_s7[ln*CX_W+VW+:VW];
      wire signed [TERM_W-1:0] grad_ii_s7 = term(grad_code_i_s7, 1'b0, grad_u_i_s7);
      wire signed [TERM_W-1:0] grad_qq_s7 = term(grad_code_q_s7, 1'b0, grad_u_q_s7);
      wire signed [TERM_W-1:0] grad_qi_s7 = term(grad_code_q_s7, 1'b0, grad_u_i_s7);
      wire signed [TERM_W-1:0] grad_iq_s7 = term(grad_code_i_s7, 1'b1, grad_u_q_s7);
      reg signed [GW-1:0] grad_sum_i_s8;
      reg signed [GW-1:0] grad_sum_q_s8;

      always @(posedge clk) begin
        grad_sum_i_s8 <= $signed(
            {grad_ii_s7[TERM_W-1], grad_ii_s7}
        ) + $signed(
            {grad_qq_s7[TERM_W-1], grad_qq_s7}
        ) + grad_half_s7;
        grad_sum_q_s8 <= $signed(
            {grad_qi_s7[TERM_W-1], grad_qi_s7}
        ) + $signed(
            {grad_iq_s7[TERM_W-1], grad_iq_s7}
        ) + grad_half_s7;
      end

      assign grad_delta_i_s8[ln*GW+:GW] = (grad_sum_i_s8 >>> MCD_EQ_STEP_BIAS) >>> grad_step_s8;
      assign grad_delta_q_s8[ln*GW+:GW] = (grad_sum_q_s8 >>> MCD_EQ_STEP_BIAS) >>> grad_step_s8;
    end
  endgenerate

endmodule
