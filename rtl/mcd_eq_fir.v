module mcd_eq_fir #(
    parameter integer LANES = 6,
    parameter integer VW = 9,
    parameter integer WU = 10,
    parameter integer KW = 22,
    parameter integer YW = 18
) (
    clk,
    fir_in_s8,
    fir_ontime_s11,
    fir_kept_s11,
    fir_total_s11,
    fir_i_s13,
    fir_q_s13
);

  `include "mcd_eq_defs.vh"

  input wire clk;

  input wire [LANES*(3*VW+3*WU+3)-1:0] fir_in_s8;
  input wire fir_ontime_s11;
  input wire [2*KW-1:0] fir_kept_s11;

  output wire [2*KW-1:0] fir_total_s11;
  output reg [YW-1:0] fir_i_s13;
  output reg [YW-1:0] fir_q_s13;

  localparam integer MULT_IN_W = 3 * VW + 3 * WU + 3;
  localparam integer PROD_W = VW + WU + 1;
  localparam integer TERM_W = PROD_W + 1;
  localparam integer SW = MCD_EQ_SUM_W;
  localparam signed [SW-1:0] ROUND_HALF = 1 <<< (MCD_EQ_Y_SHIFT - 1);
  localparam integer MA_W = WU + 1;
  localparam integer MB_W = WU;

  // products, w = a + jb and v = c + jd
  wire [LANES*TERM_W-1:0] fir_re_s9;
  wire [LANES*TERM_W-1:0] fir_im_s9;

  genvar ln;
  genvar km;
  generate
    for (ln = 0; ln < LANES; ln = ln + 1) begin : g_lane
      wire [MULT_IN_W-1:0] fir_op_s8 = fir_in_s8[ln*MULT_IN_W+:MULT_IN_W];
      wire [WU-1:0] fir_w_i_s8 = fir_op_s8[0+:WU];
      wire [WU-1:0] fir_w_q_s8 = fir_op_s8[WU+:WU];
      wire [VW-1:0] fir_v_i_s8 = fir_op_s8[2*WU+:VW];
      wire [WU:0] fir_w_sum_s8 = fir_op_s8[2*WU+VW+:WU+1];
      wire [VW:0] fir_v_diff_s8 = fir_op_s8[3*WU+VW+1+:VW+1];
      wire [VW:0] fir_v_sum_s8 = fir_op_s8[3*WU+2*VW+2+:VW+1];
      // w_sum v_i, w_i v_diff and w_q v_sum, each operand in a slot of the
      // widest, and the fill above the sample operands is never read
      /* verilator lint_off UNUSEDSIGNAL */
      wire [3*MA_W-1:0] fir_ma_s8 = {
        {(WU - VW) {1'b0}}, fir_v_sum_s8, {(WU - VW) {1'b0}}, fir_v_diff_s8, fir_w_sum_s8
      };
      wire [3*MB_W-1:0] fir_mb_s8 = {fir_w_q_s8, fir_w_i_s8, {(WU - VW) {1'b0}}, fir_v_i_s8};
      /* verilator lint_on UNUSEDSIGNAL */
      wire [3*PROD_W-1:0] fir_k_s8;

      for (km = 0; km < 3; km = km + 1) begin : g_mul
        localparam integer A_W = (km == 0) ? MA_W : VW + 1;
        localparam integer B_W = (km == 0) ? VW : MB_W;

        mcd_mul_booth #(
            .A_W  (A_W),
            .B_W  (B_W),
            .OUT_W(PROD_W)
        ) u_mul (
            .a   (fir_ma_s8[km*MA_W+:A_W]),
            .b   (fir_mb_s8[km*MB_W+:B_W]),
            .prod(fir_k_s8[km*PROD_W+:PROD_W])
        );
      end

      reg signed [PROD_W-1:0] fir_k1_s9;
      reg signed [PROD_W-1:0] fir_k2_s9;
      reg signed [PROD_W-1:0] fir_k3_s9;

      always @(posedge clk) begin
        fir_k1_s9 <= fir_k_s8[0*PROD_W+:PROD_W];
        fir_k2_s9 <= fir_k_s8[1*PROD_W+:PROD_W];
        fir_k3_s9 <= fir_k_s8[2*PROD_W+:PROD_W];
      end

      assign fir_re_s9[ln*TERM_W+:TERM_W] = $signed(
          {fir_k1_s9[PROD_W-1], fir_k1_s9}
      ) - $signed(
          {fir_k3_s9[PROD_W-1], fir_k3_s9}
      );
      assign fir_im_s9[ln*TERM_W+:TERM_W] = $signed(
          {fir_k1_s9[PROD_W-1], fir_k1_s9}
      ) + $signed(
          {fir_k2_s9[PROD_W-1], fir_k2_s9}
      );
    end
  endgenerate

  function signed [SW-1:0] term;
    input [LANES*TERM_W-1:0] terms;
    input integer index;
    begin
      term = {{(SW - TERM_W) {terms[index*TERM_W+TERM_W-1]}}, terms[index*TERM_W+:TERM_W]};
    end
  endfunction

  // two sums of three complex terms, then their total
  reg signed [SW-1:0] fir_re_lo_s10;
  reg signed [SW-1:0] fir_re_hi_s10;
  reg signed [SW-1:0] fir_im_lo_s10;
  reg signed [SW-1:0] fir_im_hi_s10;

  always @(posedge clk) begin
    fir_re_lo_s10 <= term(fir_re_s9, 0) + term(fir_re_s9, 1) + term(fir_re_s9, 2);
    fir_re_hi_s10 <= term(fir_re_s9, 3) + term(fir_re_s9, 4) + term(fir_re_s9, 5);
    fir_im_lo_s10 <= term(fir_im_s9, 0) + term(fir_im_s9, 1) + term(fir_im_s9, 2);
    fir_im_hi_s10 <= term(fir_im_s9, 3) + term(fir_im_s9, 4) + term(fir_im_s9, 5);
  end

  reg signed [SW-1:0] fir_re_sum_s11;
  reg signed [SW-1:0] fir_im_sum_s11;

  always @(posedge clk) begin
    fir_re_sum_s11 <= fir_re_lo_s10 + fir_re_hi_s10;
    fir_im_sum_s11 <= fir_im_lo_s10 + fir_im_hi_s10;
  end

  // an on-time item adds the half kept by the item before it
  wire [KW-1:0] fir_kept_re_part_s11 = fir_kept_s11[0+:KW];
  wire [KW-1:0] fir_kept_im_part_s11 = fir_kept_s11[KW+:KW];
  wire signed [SW-1:0] fir_kept_re_s11 = fir_ontime_s11 ? $signed(
      {{(SW - KW) {fir_kept_re_part_s11[KW-1]}}, fir_kept_re_part_s11}
  ) + ROUND_HALF : {SW{1'b0}};
  wire signed [SW-1:0] fir_kept_im_s11 = fir_ontime_s11 ? $signed(
      {{(SW - KW) {fir_kept_im_part_s11[KW-1]}}, fir_kept_im_part_s11}
  ) + ROUND_HALF : {SW{1'b0}};
  wire signed [SW-1:0] fir_re_s11 = fir_re_sum_s11 + fir_kept_re_s11;
  wire signed [SW-1:0] fir_im_s11 = fir_im_sum_s11 + fir_kept_im_s11;

  // the half sum of five lanes stays within KW bits, so only those are kept
  assign fir_total_s11 = {fir_im_s11[KW-1:0], fir_re_s11[KW-1:0]};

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
  wire [YW-1:0] fir_re_sat_s12;
  wire [YW-1:0] fir_im_sat_s12;

  mcd_eq_sat #(
      .IW(SW),
      .OW(YW)
  ) u_sat_re (
      .sat_in (fir_re_shift_s12),
      .sat_out(fir_re_sat_s12)
  );

  mcd_eq_sat #(
      .IW(SW),
      .OW(YW)
  ) u_sat_im (
      .sat_in (fir_im_shift_s12),
      .sat_out(fir_im_sat_s12)
  );

  always @(posedge clk) begin
    fir_i_s13 <= fir_ontime_s12 ? fir_re_sat_s12 : {YW{1'b0}};
    fir_q_s13 <= fir_ontime_s12 ? fir_im_sat_s12 : {YW{1'b0}};
  end

endmodule
