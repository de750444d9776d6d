// the table has 64 steps per quarter, so the four low angle bits are dropped
module mcd_car_phasor (
    phasor_angle,
    phasor_cos,
    phasor_sin
);

  `include "mcd_car_defs.vh"

  /* verilator lint_off UNUSEDSIGNAL */
  input wire [CAR_ANGLE_W-1:0] phasor_angle;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [CAR_TERM_W-1:0] phasor_cos;
  output wire [CAR_TERM_W-1:0] phasor_sin;

  wire [CAR_PHASOR_AW-1:0] phasor_index = phasor_angle[9:4];
  wire [CAR_PHASOR_TAB_W-1:0] phasor_near;
  wire [CAR_PHASOR_TAB_W-1:0] phasor_far;

  mcd_car_est_rom u_near_rom (
      .addr(phasor_index),
      .data(phasor_near)
  );

  mcd_car_est_rom u_far_rom (
      .addr(~phasor_index),
      .data(phasor_far)
  );

  mcd_car_quad #(
      .TAB_W(CAR_PHASOR_TAB_W),
      .OUT_W(CAR_TERM_W)
  ) u_quad (
      .quad_sel (phasor_angle[11:10]),
      .quad_near(phasor_near),
      .quad_far (phasor_far),
      .quad_sin (phasor_sin),
      .quad_cos (phasor_cos)
  );

endmodule
