module mcd_eq_fir (
    input wire clk,

    input wire [431:0] fir_in_s8,
    input wire         fir_ontime_s11,
    input wire [ 55:0] fir_kept_s11,

    output wire [55:0] fir_total_s11,
    output reg  [17:0] fir_i_s13,
    output reg  [17:0] fir_q_s13
);

  `include "mcd_defs.vh"
  `include "mcd_eq_defs.vh"

  localparam integer VW = MCD_EQ_VW;
  localparam integer WU = MCD_EQ_TAP_USE_W;
  localparam integer MULT_IN_W = 3 * VW + 3 * WU + 3;
  localparam integer PROD_W = VW + WU + 1;
  localparam integer TERM_W = PROD_W + 1;
  localparam integer SW = MCD_EQ_SUM_W;
  localparam signed [SW-1:0] ROUND_HALF = 1 <<< (MCD_EQ_Y_SHIFT - 1);

  // products, w = a + jb and v = c + jd
  wire [MCD_EQ_LANES*TERM_W-1:0] fir_re_s10;
  wire [MCD_EQ_LANES*TERM_W-1:0] fir_im_s10;

  genvar ln;
  generate
    for (ln = 0; ln < MCD_EQ_LANES; ln = ln + 1) begin : g_lane
      wire [MULT_IN_W-1:0] fir_op_s8 = fir_in_s8[ln*MULT_IN_W+:MULT_IN_W];
      wire [WU-1:0] fir_w_i_s8 = fir_op_s8[0+:WU];
      wire [WU-1:0] fir_w_q_s8 = fir_op_s8[WU+:WU];
      wire [VW-1:0] fir_v_i_s8 = fir_op_s8[2*WU+:VW];
      wire [WU:0] fir_w_sum_s8 = fir_op_s8[2*WU+VW+:WU+1];
      wire [VW:0] fir_v_diff_s8 = fir_op_s8[3*WU+VW+1+:VW+1];
      wire [VW:0] fir_v_sum_s8 = fir_op_s8[3*WU+2*VW+2+:VW+1];
      reg signed [PROD_W-1:0] fir_k1_s9;
      reg signed [PROD_W-1:0] fir_k2_s9;
      reg signed [PROD_W-1:0] fir_k3_s9;

      always @(posedge clk) begin
        fir_k1_s9 <= $signed(fir_v_i_s8) * $signed(fir_w_sum_s8);
        fir_k2_s9 <= $signed(fir_w_i_s8) * $signed(fir_v_diff_s8);
        fir_k3_s9 <= $signed(fir_w_q_s8) * $signed(fir_v_sum_s8);
      end

      reg signed [TERM_W-1:0] fir_re_q;
      reg signed [TERM_W-1:0] fir_im_q;

      always @(posedge clk) begin
        fir_re_q <= fir_k1_s9 - fir_k3_s9;
        fir_im_q <= fir_k1_s9 + fir_k2_s9;
      end

      assign fir_re_s10[ln*TERM_W+:TERM_W] = fir_re_q;
      assign fir_im_s10[ln*TERM_W+:TERM_W] = fir_im_q;
    end
  endgenerate

  function signed [SW-1:0] term;
    input [MCD_EQ_LANES*TERM_W-1:0] terms;
    input integer index;
    begin
      term = {{(SW - TERM_W) {terms[index*TERM_W+TERM_W-1]}}, terms[index*TERM_W+:TERM_W]};
    end
  endfunction

  // two sums of three lanes
  reg signed [SW-1:0] fir_re_lo_s11;
  reg signed [SW-1:0] fir_re_hi_s11;
  reg signed [SW-1:0] fir_im_lo_s11;
  reg signed [SW-1:0] fir_im_hi_s11;

  always @(posedge clk) begin
    fir_re_lo_s11 <= term(fir_re_s10, 0) + term(fir_re_s10, 1) + term(fir_re_s10, 2);
    fir_re_hi_s11 <= term(fir_re_s10, 3) + term(fir_re_s10, 4) + term(fir_re_s10, 5);
    fir_im_lo_s11 <= term(fir_im_s10, 0) + term(fir_im_s10, 1) + term(fir_im_s10, 2);
    fir_im_hi_s11 <= term(fir_im_s10, 3) + term(fir_im_s10, 4) + term(fir_im_s10, 5);
  end

  // an on-time item adds the half kept by the item before it
  wire signed [SW-1:0] fir_kept_re_s11 = fir_ontime_s11 ? $signed(
      fir_kept_s11[0+:SW]
  ) + ROUND_HALF : {SW{1'b0}};
  wire signed [SW-1:0] fir_kept_im_s11 = fir_ontime_s11 ? $signed(
      fir_kept_s11[SW+:SW]
  ) + ROUND_HALF : {SW{1'b0}};
  wire signed [SW-1:0] fir_re_s11 = fir_re_lo_s11 + fir_re_hi_s11 + fir_kept_re_s11;
  wire signed [SW-1:0] fir_im_s11 = fir_im_lo_s11 + fir_im_hi_s11 + fir_kept_im_s11;

  assign fir_total_s11 = {fir_im_s11, fir_re_s11};

  reg signed [SW-1:0] fir_re_s12;
  reg signed [SW-1:0] fir_im_s12;
  reg fir_ontime_s12;

  always @(posedge clk) begin
    fir_re_s12 <= fir_re_s11;
    fir_im_s12 <= fir_im_s11;
    fir_ontime_s12 <= fir_ontime_s11;
  end

  // scale and saturate, other items carry zero
  wire signed [SW-1:0] fir_re_shift_s12 = fir_re_s12 >>> MCD_EQ_Y_SHIFT;
  wire signed [SW-1:0] fir_im_shift_s12 = fir_im_s12 >>> MCD_EQ_Y_SHIFT;
  wire [MCD_SW-1:0] fir_re_sat_s12;
  wire [MCD_SW-1:0] fir_im_sat_s12;

  mcd_eq_sat #(
      .IW(SW),
      .OW(MCD_SW)
  ) u_sat_re (
      .sat_in (fir_re_shift_s12),
      .sat_out(fir_re_sat_s12)
  );

  mcd_eq_sat #(
      .IW(SW),
      .OW(MCD_SW)
  ) u_sat_im (
      .sat_in (fir_im_shift_s12),
      .sat_out(fir_im_sat_s12)
  );

  always @(posedge clk) begin
    fir_i_s13 <= fir_ontime_s12 ? fir_re_sat_s12 : {MCD_SW{1'b0}};
    fir_q_s13 <= fir_ontime_s12 ? fir_im_sat_s12 : {MCD_SW{1'b0}};
  end

endmodule
