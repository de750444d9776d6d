// the table has 64 steps per quarter, so the four low angle bits are dropped
/* verilator lint_off UNUSEDSIGNAL */
module mcd_car_phasor (
    input  wire [11:0] phasor_angle,
    output reg  [ 9:0] phasor_cos,
    output reg  [ 9:0] phasor_sin
);
  /* verilator lint_on UNUSEDSIGNAL */

  wire [1:0] phasor_quad = phasor_angle[11:10];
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

  wire [9:0] phasor_pos_near = {1'b0, phasor_near};
  wire [9:0] phasor_pos_far = {1'b0, phasor_far};

  always @(*) begin
    case (phasor_quad)
      2'd0: begin
        phasor_sin = phasor_pos_near;
        phasor_cos = phasor_pos_far;
      end
      2'd1: begin
        phasor_sin = phasor_pos_far;
        phasor_cos = -phasor_pos_near;
      end
      2'd2: begin
        phasor_sin = -phasor_pos_near;
        phasor_cos = -phasor_pos_far;
      end
      default: begin
        phasor_sin = -phasor_pos_far;
        phasor_cos = phasor_pos_near;
      end
    endcase
  end

endmodule
