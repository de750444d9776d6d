module mcd_car_pd (
    clk,
    car_yi_s5,
    car_yq_s5,
    car_mod_s5,
    car_pos_i_s7,
    car_pos_q_s7,
    car_dec_s7,
    car_e_s7,
    car_rad_s7
);

  `include "mcd_defs.vh"
  `include "mcd_car_defs.vh"

  input wire clk;

  // derotated symbol and modulation
  input wire [MCD_SW-1:0] car_yi_s5;
  input wire [MCD_SW-1:0] car_yq_s5;
  input wire [MCD_MOD_W-1:0] car_mod_s5;

  // decision and phase error two cycles later
  output reg car_pos_i_s7;
  output reg car_pos_q_s7;
  output reg [CAR_DEC_W-1:0] car_dec_s7;
  output reg [CAR_ERR_W-1:0] car_e_s7;
  output reg [MCD_SW-1:0] car_rad_s7;

  // sign terms, abs(y) and v
  wire car_pos_i_s5 = ~car_yi_s5[MCD_SW-1];
  wire car_pos_q_s5 = ~car_yq_s5[MCD_SW-1];
  wire signed [MCD_SW:0] car_yi_ext_s5 = {car_yi_s5[MCD_SW-1], car_yi_s5};
  wire signed [MCD_SW:0] car_yq_ext_s5 = {car_yq_s5[MCD_SW-1], car_yq_s5};
  wire signed [MCD_SW:0] car_abs_i_s5 = car_pos_i_s5 ? car_yi_ext_s5 : -car_yi_ext_s5;
  wire signed [MCD_SW:0] car_abs_q_s5 = car_pos_q_s5 ? car_yq_ext_s5 : -car_yq_ext_s5;
  wire signed [MCD_SW:0] car_e_axis_i_s5 = car_pos_i_s5 ? car_yq_ext_s5 : -car_yq_ext_s5;
  wire signed [MCD_SW:0] car_e_axis_q_s5 = car_pos_q_s5 ? -car_yi_ext_s5 : car_yi_ext_s5;
  wire signed [CAR_ERR_W-1:0] car_v_s5 = $signed(
      {car_e_axis_i_s5[MCD_SW], car_e_axis_i_s5}
  ) + $signed(
      {car_e_axis_q_s5[MCD_SW], car_e_axis_q_s5}
  );
  wire [MCD_SW+6:0] car_abs_i_wide_s5 = {6'd0, car_abs_i_s5};
  wire [MCD_SW+6:0] car_abs_q_wide_s5 = {6'd0, car_abs_q_s5};
  wire [MCD_SW:0] car_abs_sum_s5 = car_abs_i_s5 + car_abs_q_s5;

  reg [MCD_MOD_W-1:0] car_mod_s6;
  reg car_pos_i_s6;
  reg car_pos_q_s6;
  reg [MCD_SW-1:0] car_abs_i_s6;
  reg [MCD_SW-1:0] car_abs_q_s6;
  reg signed [MCD_SW:0] car_e_axis_i_s6;
  reg signed [MCD_SW:0] car_e_axis_q_s6;
  reg signed [CAR_ERR_W-1:0] car_v_s6;
  reg [MCD_SW+6:0] car_tan_i_hi_s6;
  reg [MCD_SW+6:0] car_tan_i_lo_s6;
  reg [MCD_SW+6:0] car_tan_q_hi_s6;
  reg [MCD_SW+6:0] car_tan_q_lo_s6;
  reg [MCD_SW:0] car_abs_sum_s6;

  // 53 abs(y) split as (32 + 16) and (4 + 1)
  always @(posedge clk) begin
    car_mod_s6 <= car_mod_s5;
    car_pos_i_s6 <= car_pos_i_s5;
    car_pos_q_s6 <= car_pos_q_s5;
    car_abs_i_s6 <= car_abs_i_s5[MCD_SW-1:0];
    car_abs_q_s6 <= car_abs_q_s5[MCD_SW-1:0];
    car_e_axis_i_s6 <= car_e_axis_i_s5;
    car_e_axis_q_s6 <= car_e_axis_q_s5;
    car_v_s6 <= car_v_s5;
    car_tan_i_hi_s6 <= (car_abs_i_wide_s5 << 5) + (car_abs_i_wide_s5 << 4);
    car_tan_i_lo_s6 <= (car_abs_i_wide_s5 << 2) + car_abs_i_wide_s5;
    car_tan_q_hi_s6 <= (car_abs_q_wide_s5 << 5) + (car_abs_q_wide_s5 << 4);
    car_tan_q_lo_s6 <= (car_abs_q_wide_s5 << 2) + car_abs_q_wide_s5;
    car_abs_sum_s6 <= car_abs_sum_s5;
  end

  // sector test and 45 v
  wire [MCD_SW+6:0] car_tan_i_s6 = car_tan_i_hi_s6 + car_tan_i_lo_s6;
  wire [MCD_SW+6:0] car_tan_q_s6 = car_tan_q_hi_s6 + car_tan_q_lo_s6;
  wire [MCD_SW+6:0] car_abs_i_scaled_s6 = {car_abs_i_s6, {CAR_TAN_SHIFT{1'b0}}};
  wire [MCD_SW+6:0] car_abs_q_scaled_s6 = {car_abs_q_s6, {CAR_TAN_SHIFT{1'b0}}};
  wire car_near_i_s6 = car_abs_q_scaled_s6 <= car_tan_i_s6;
  wire car_near_q_s6 = car_abs_i_scaled_s6 <= car_tan_q_s6;

  wire signed [CAR_ERR_W+5:0] car_v_wide_s6 = {{6{car_v_s6[CAR_ERR_W-1]}}, car_v_s6};
  // the low bits of 45 v fall below the detector lsb
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [CAR_ERR_W+5:0] car_v45_s6 = ((car_v_wide_s6 <<< 5) + (car_v_wide_s6 <<< 3)) +
      ((car_v_wide_s6 <<< 2) + car_v_wide_s6);
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [CAR_ERR_W-1:0] car_e_diag_s6 = car_v45_s6[CAR_ERR_W+5:CAR_DIAG_SHIFT];

  // radial part on a diagonal, 45 (abs(y_i) + abs(y_q)) >>> 6
  wire [MCD_SW+6:0] car_sum_wide_s6 = {6'd0, car_abs_sum_s6};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MCD_SW+6:0] car_sum45_s6 = ((car_sum_wide_s6 << 5) + (car_sum_wide_s6 << 3)) +
      ((car_sum_wide_s6 << 2) + car_sum_wide_s6);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [MCD_SW-1:0] car_rad_diag_s6 = car_sum45_s6[MCD_SW+CAR_DIAG_SHIFT-1:CAR_DIAG_SHIFT];

  // decision and phase error
  reg [2:0] car_dec_s6;
  reg signed [CAR_ERR_W-1:0] car_e_s6;
  reg [MCD_SW-1:0] car_rad_s6;

  always @(*) begin
    case (car_mod_s6)
      MCD_MOD_BPSK: car_dec_s6 = CAR_DEC_AXIS_I;
      MCD_MOD_QPSK: car_dec_s6 = CAR_DEC_DIAG;
      default: begin
        if (car_near_i_s6) begin
          car_dec_s6 = CAR_DEC_AXIS_I;
        end else if (car_near_q_s6) begin
          car_dec_s6 = CAR_DEC_AXIS_Q;
        end else begin
          car_dec_s6 = CAR_DEC_DIAG;
        end
      end
    endcase
    case (car_dec_s6)
      CAR_DEC_AXIS_I: begin
        car_e_s6   = {car_e_axis_i_s6[MCD_SW], car_e_axis_i_s6};
        car_rad_s6 = car_abs_i_s6;
      end
      CAR_DEC_AXIS_Q: begin
        car_e_s6   = {car_e_axis_q_s6[MCD_SW], car_e_axis_q_s6};
        car_rad_s6 = car_abs_q_s6;
      end
      default: begin
        car_e_s6   = car_e_diag_s6;
        car_rad_s6 = car_rad_diag_s6;
      end
    endcase
  end

  always @(posedge clk) begin
    car_pos_i_s7 <= car_pos_i_s6;
    car_pos_q_s7 <= car_pos_q_s6;
    car_dec_s7 <= car_dec_s6;
    car_e_s7 <= car_e_s6;
    car_rad_s7 <= car_rad_s6;
  end

endmodule
