module mcd_car_rot #(
    parameter integer IN_W   = 18,
    parameter integer COEF_W = 13
) (
    clk,
    rot_sum,
    rot_a,
    rot_b,
    rot_cos,
    rot_smc,
    rot_cps,
    rot_i,
    rot_q
);

  `include "mcd_defs.vh"
  `include "mcd_car_defs.vh"

  input wire clk;

  // operand, a + b precomputed
  input wire [IN_W:0] rot_sum;
  input wire [IN_W-1:0] rot_a;
  input wire [IN_W-1:0] rot_b;

  // coefficients c, s - c and c + s
  input wire [COEF_W-1:0] rot_cos;
  input wire [COEF_W-1:0] rot_smc;
  input wire [COEF_W-1:0] rot_cps;

  // rotated value two cycles later
  output reg [MCD_SW-1:0] rot_i;
  output reg [MCD_SW-1:0] rot_q;

  localparam integer PROD_W = IN_W + 1 + COEF_W;
  localparam integer SUM_W = PROD_W + 1;
  localparam integer WIDE_W = 40;

  function [MCD_SW-1:0] sat_sample;
    input signed [WIDE_W-1:0] value;
    begin
      if (value > $signed(40'sd131071)) begin
        sat_sample = 18'h1FFFF;
      end else if (value < $signed(-40'sd131072)) begin
        sat_sample = 18'h20000;
      end else begin
        sat_sample = value[MCD_SW-1:0];
      end
    end
  endfunction

  // three products, the coefficient booth-recoded
  wire [PROD_W-1:0] car_rot_k1_s0;
  wire [PROD_W-1:0] car_rot_ka_s0;
  wire [PROD_W-1:0] car_rot_kb_s0;

  mcd_mul_booth #(
      .A_W  (IN_W + 1),
      .B_W  (COEF_W),
      .OUT_W(PROD_W)
  ) u_k1 (
      .a   (rot_sum),
      .b   (rot_cos),
      .prod(car_rot_k1_s0)
  );

  mcd_mul_booth #(
      .A_W  (IN_W),
      .B_W  (COEF_W),
      .OUT_W(PROD_W)
  ) u_ka (
      .a   (rot_a),
      .b   (rot_smc),
      .prod(car_rot_ka_s0)
  );

  mcd_mul_booth #(
      .A_W  (IN_W),
      .B_W  (COEF_W),
      .OUT_W(PROD_W)
  ) u_kb (
      .a   (rot_b),
      .b   (rot_cps),
      .prod(car_rot_kb_s0)
  );

  reg signed [PROD_W-1:0] car_rot_k1_s1;
  reg signed [PROD_W-1:0] car_rot_ka_s1;
  reg signed [PROD_W-1:0] car_rot_kb_s1;

  always @(posedge clk) begin
    car_rot_k1_s1 <= car_rot_k1_s0;
    car_rot_ka_s1 <= car_rot_ka_s0;
    car_rot_kb_s1 <= car_rot_kb_s0;
  end

  // post-adds, floor shift and saturation
  wire signed [SUM_W-1:0] car_rot_i_full_s1 = car_rot_k1_s1 - car_rot_kb_s1;
  wire signed [SUM_W-1:0] car_rot_q_full_s1 = car_rot_k1_s1 + car_rot_ka_s1;
  wire signed [WIDE_W-1:0] car_rot_i_shift_s1 = $signed(
      {{(WIDE_W - SUM_W) {car_rot_i_full_s1[SUM_W-1]}}, car_rot_i_full_s1}
  ) >>> CAR_ROT_SHIFT;
  wire signed [WIDE_W-1:0] car_rot_q_shift_s1 = $signed(
      {{(WIDE_W - SUM_W) {car_rot_q_full_s1[SUM_W-1]}}, car_rot_q_full_s1}
  ) >>> CAR_ROT_SHIFT;
  wire [MCD_SW-1:0] car_rot_i_sat_s1 = sat_sample(car_rot_i_shift_s1);
  wire [MCD_SW-1:0] car_rot_q_sat_s1 = sat_sample(car_rot_q_shift_s1);

  always @(posedge clk) begin
    rot_i <= car_rot_i_sat_s1;
    rot_q <= car_rot_q_sat_s1;
  end

endmodule
