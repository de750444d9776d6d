module mcd_eq_fir (
    input wire clk,

    input wire [1088:0] fir_in_s8,

    output reg [17:0] fir_i_s13,
    output reg [17:0] fir_q_s13
);

  `include "mcd_defs.vh"
  `include "mcd_eq_defs.vh"

  localparam integer XW = MCD_EQ_XW;
  localparam integer PRE_W = XW + 1;
  localparam integer MULT_IN_W = 3 * XW + 3 * PRE_W;
  localparam integer PROD_W = XW + PRE_W;
  localparam integer TERM_W = PROD_W + 1;
  localparam integer SUM_W = TERM_W + 4;
  localparam signed [SUM_W-1:0] ROUND_HALF = 1 <<< (MCD_EQ_TAP_FRAC - 1);

  // products, w = a + jb and x = c + jd
  wire [MCD_EQ_TAPS*TERM_W-1:0] fir_re_s10;
  wire [MCD_EQ_TAPS*TERM_W-1:0] fir_im_s10;

  genvar tp;
  generate
    for (tp = 0; tp < MCD_EQ_TAPS; tp = tp + 1) begin : g_tap
      wire [MULT_IN_W-1:0] fir_op_s8 = fir_in_s8[tp*MULT_IN_W+:MULT_IN_W];
      wire [XW-1:0] fir_w_i_s8 = fir_op_s8[0+:XW];
      wire [XW-1:0] fir_w_q_s8 = fir_op_s8[XW+:XW];
      wire [XW-1:0] fir_x_i_s8 = fir_op_s8[2*XW+:XW];
      wire [PRE_W-1:0] fir_w_sum_s8 = fir_op_s8[3*XW+:PRE_W];
      wire [PRE_W-1:0] fir_x_diff_s8 = fir_op_s8[3*XW+PRE_W+:PRE_W];
      wire [PRE_W-1:0] fir_x_sum_s8 = fir_op_s8[3*XW+2*PRE_W+:PRE_W];
      reg signed [PROD_W-1:0] fir_k1_s9;
      reg signed [PROD_W-1:0] fir_k2_s9;
      reg signed [PROD_W-1:0] fir_k3_s9;

      always @(posedge clk) begin
        fir_k1_s9 <= $signed(fir_x_i_s8) * $signed(fir_w_sum_s8);
        fir_k2_s9 <= $signed(fir_w_i_s8) * $signed(fir_x_diff_s8);
        fir_k3_s9 <= $signed(fir_w_q_s8) * $signed(fir_x_sum_s8);
      end

      reg signed [TERM_W-1:0] fir_re_q;
      reg signed [TERM_W-1:0] fir_im_q;

      always @(posedge clk) begin
        fir_re_q <= fir_k1_s9 - fir_k3_s9;
        fir_im_q <= fir_k1_s9 + fir_k2_s9;
      end

      assign fir_re_s10[tp*TERM_W+:TERM_W] = fir_re_q;
      assign fir_im_s10[tp*TERM_W+:TERM_W] = fir_im_q;
    end
  endgenerate

  // adder tree, two levels per stage
  reg signed [SUM_W-1:0] fir_re_s11 [0:2];
  reg signed [SUM_W-1:0] fir_im_s11 [0:2];
  reg signed [SUM_W-1:0] fir_re_s12;
  reg signed [SUM_W-1:0] fir_im_s12;

  function signed [SUM_W-1:0] term;
    input [MCD_EQ_TAPS*TERM_W-1:0] terms;
    input integer index;
    begin
      if (index < MCD_EQ_TAPS) begin
        term = {{(SUM_W - TERM_W) {terms[index*TERM_W+TERM_W-1]}}, terms[index*TERM_W+:TERM_W]};
      end else begin
        term = {SUM_W{1'b0}};
      end
    end
  endfunction

  always @(posedge clk) begin
    fir_re_s11[0] <= term(
        fir_re_s10, 0
    ) + term(
        fir_re_s10, 1
    ) + term(
        fir_re_s10, 2
    ) + term(
        fir_re_s10, 3
    );
    fir_re_s11[1] <= term(
        fir_re_s10, 4
    ) + term(
        fir_re_s10, 5
    ) + term(
        fir_re_s10, 6
    ) + term(
        fir_re_s10, 7
    );
    fir_re_s11[2] <= term(fir_re_s10, 8) + term(fir_re_s10, 9) + term(fir_re_s10, 10);
    fir_im_s11[0] <= term(
        fir_im_s10, 0
    ) + term(
        fir_im_s10, 1
    ) + term(
        fir_im_s10, 2
    ) + term(
        fir_im_s10, 3
    );
    fir_im_s11[1] <= term(
        fir_im_s10, 4
    ) + term(
        fir_im_s10, 5
    ) + term(
        fir_im_s10, 6
    ) + term(
        fir_im_s10, 7
    );
    fir_im_s11[2] <= term(fir_im_s10, 8) + term(fir_im_s10, 9) + term(fir_im_s10, 10);
  end

  always @(posedge clk) begin
    fir_re_s12 <= fir_re_s11[0] + fir_re_s11[1] + fir_re_s11[2] + ROUND_HALF;
    fir_im_s12 <= fir_im_s11[0] + fir_im_s11[1] + fir_im_s11[2] + ROUND_HALF;
  end

  // scale and saturate
  wire signed [SUM_W-1:0] fir_re_shift_s12 = fir_re_s12 >>> MCD_EQ_TAP_FRAC;
  wire signed [SUM_W-1:0] fir_im_shift_s12 = fir_im_s12 >>> MCD_EQ_TAP_FRAC;
  wire [MCD_SW-1:0] fir_re_sat_s12;
  wire [MCD_SW-1:0] fir_im_sat_s12;

  mcd_eq_sat #(
      .IW(SUM_W),
      .OW(MCD_SW)
  ) u_sat_re (
      .sat_in (fir_re_shift_s12),
      .sat_out(fir_re_sat_s12)
  );

  mcd_eq_sat #(
      .IW(SUM_W),
      .OW(MCD_SW)
  ) u_sat_im (
      .sat_in (fir_im_shift_s12),
      .sat_out(fir_im_sat_s12)
  );

  always @(posedge clk) begin
    fir_i_s13 <= fir_re_sat_s12;
    fir_q_s13 <= fir_im_sat_s12;
  end

endmodule
