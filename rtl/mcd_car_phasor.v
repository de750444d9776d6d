// the table has 64 steps per quarter, so the four low angle bits are dropped
/* verilator lint_off UNUSEDSIGNAL */
module mcd_car_phasor (
    input  wire [11:0] phasor_angle,
    output wire [ 9:0] phasor_cos,
    output wire [ 9:0] phasor_sin
);
  /* verilator lint_on UNUSEDSIGNAL */

  wire [5:0] phasor_index = phasor_angle[9:4];
  wire [8:0] phasor_near;
  wire [8:0] phasor_far;

  mcd_car_est_rom u_near_rom (
      .addr(phasor_index),
      .data(phasor_near)
  );

  mcd_car_est_rom u_far_rom (
      .addr(~phasor_index),
      .data(phasor_far)
  );

  mcd_car_quad #(
      .TAB_W(9),
      .OUT_W(10)
  ) u_quad (
      .quad_sel (phasor_angle[11:10]),
      .quad_near(phasor_near),
      .quad_far (phasor_far),
      .quad_sin (phasor_sin),
      .quad_cos (phasor_cos)
  );

endmodule
