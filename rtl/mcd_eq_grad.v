module mcd_eq_grad (
    input wire clk,

    input wire [  7:0] grad_err_s4,
    input wire [  4:0] grad_shift_s4,
    input wire [131:0] grad_reg_s4,

    output reg [149:0] grad_delta_i_s7,
    output reg [149:0] grad_delta_q_s7
);

  `include "mcd_eq_defs.vh"

  localparam integer VW = MCD_EQ_VW;
  localparam integer CX_W = 2 * VW;
  localparam integer QW = MCD_EQ_QW;
  localparam integer GW = MCD_EQ_GRAD_W;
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
        term = $signed({{(TERM_W - VW - 1) {signed_sample[VW]}}, signed_sample}) <<<
            (level + MCD_EQ_QPOW_BASE[MCD_EQ_QLEVEL_W:0]);
      end
    end
  endfunction

  reg [2*QW-1:0] grad_err_s5;
  reg [MCD_EQ_SHIFT_W-1:0] grad_shift_s5;
  reg [MCD_EQ_SHIFT_W-1:0] grad_shift_s6;
  reg [MCD_EQ_LANES*CX_W-1:0] grad_reg_s5;

  always @(posedge clk) begin
    grad_err_s5   <= grad_err_s4;
    grad_shift_s5 <= grad_shift_s4;
    grad_shift_s6 <= grad_shift_s5;
    grad_reg_s5   <= grad_reg_s4;
  end

  wire [QW-1:0] grad_code_i_s5 = grad_err_s5[0+:QW];
  wire [QW-1:0] grad_code_q_s5 = grad_err_s5[QW+:QW];

  // rounding constant of the tap step
  wire signed [GW-1:0] grad_half_s6 = $signed({{(GW - 1) {1'b0}}, 1'b1} << (grad_shift_s6 - 1'b1));

  // e conj(u) from four signed shifts per lane
  genvar ln;
  generate
    for (ln = 0; ln < MCD_EQ_LANES; ln = ln + 1) begin : g_lane
      wire [VW-1:0] grad_u_i_s5 = grad_reg_s5[ln*CX_W+:VW];
      wire [VW-1:0] grad_u_q_s5 = grad_reg_s5[ln*CX_W+VW+:VW];
      reg signed [TERM_W-1:0] grad_ii_s6;
      reg signed [TERM_W-1:0] grad_qq_s6;
      reg signed [TERM_W-1:0] grad_qi_s6;
      reg signed [TERM_W-1:0] grad_iq_s6;

      always @(posedge clk) begin
        grad_ii_s6 <= term(grad_code_i_s5, 1'b0, grad_u_i_s5);
        grad_qq_s6 <= term(grad_code_q_s5, 1'b0, grad_u_q_s5);
        grad_qi_s6 <= term(grad_code_q_s5, 1'b0, grad_u_i_s5);
        grad_iq_s6 <= term(grad_code_i_s5, 1'b1, grad_u_q_s5);
      end

      wire signed [GW-1:0] grad_sum_i_s6 = $signed(
          {grad_ii_s6[TERM_W-1], grad_ii_s6}
      ) + $signed(
          {grad_qq_s6[TERM_W-1], grad_qq_s6}
      ) + grad_half_s6;
      wire signed [GW-1:0] grad_sum_q_s6 = $signed(
          {grad_qi_s6[TERM_W-1], grad_qi_s6}
      ) + $signed(
          {grad_iq_s6[TERM_W-1], grad_iq_s6}
      ) + grad_half_s6;

      always @(posedge clk) begin
        grad_delta_i_s7[ln*GW+:GW] <= grad_sum_i_s6 >>> grad_shift_s6;
        grad_delta_q_s7[ln*GW+:GW] <= grad_sum_q_s6 >>> grad_shift_s6;
      end
    end
  endgenerate

endmodule
