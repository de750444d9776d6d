module mcd_car_cordic #(
    parameter integer IN_W = 18
) (
    clk,
    cordic_x,
    cordic_y,
    cordic_angle
);

  `include "mcd_car_defs.vh"

  input wire clk;

  // vector in cycle 0
  input wire [IN_W-1:0] cordic_x;
  input wire [IN_W-1:0] cordic_y;

  // angle in 2^-12 cycles from cycle 7
  output wire [CAR_ANGLE_W-1:0] cordic_angle;

  localparam integer NORM_W = 12;
  localparam integer PART_W = 14;
  localparam integer ANGLE_W = 12;
  localparam integer SHIFT_MAX = IN_W - NORM_W;
  localparam integer SHIFT_W = (SHIFT_MAX > 0) ? $clog2(SHIFT_MAX + 1) : 1;
  localparam [ANGLE_W-1:0] ANGLE_HALF = 12'd2048;
  localparam integer ITERATIONS = 10;

  function [ANGLE_W-1:0] atan_step;
    input integer step;
    begin
      case (step)
        0: atan_step = 12'd512;
        1: atan_step = 12'd302;
        2: atan_step = 12'd160;
        3: atan_step = 12'd81;
        4: atan_step = 12'd41;
        5: atan_step = 12'd20;
        6: atan_step = 12'd10;
        7: atan_step = 12'd5;
        8: atan_step = 12'd3;
        default: atan_step = 12'd1;
      endcase
    end
  endfunction

  // a part fits 12 bits when its bits above bit 10 all equal the sign
  function fits;
    input [IN_W-1:0] value;
    input integer shift;
    reg [IN_W-1:0] top;
    begin
      top  = $signed(value) >>> (shift + NORM_W - 1);
      fits = (top == {IN_W{1'b0}}) || (top == {IN_W{1'b1}});
    end
  endfunction

  // scale to 12 bits
  reg [SHIFT_W-1:0] cordic_shift_s0;
  integer shift;

  always @(*) begin
    cordic_shift_s0 = SHIFT_MAX[SHIFT_W-1:0];
    for (shift = SHIFT_MAX; shift >= 0; shift = shift - 1) begin
      if (fits(cordic_x, shift) && fits(cordic_y, shift)) begin
        cordic_shift_s0 = shift[SHIFT_W-1:0];
      end
    end
  end

  // the bits above the scaled part are sign copies
  /* verilator lint_off UNUSEDSIGNAL */
  wire [IN_W-1:0] cordic_xs_s0 = $signed(cordic_x) >>> cordic_shift_s0;
  wire [IN_W-1:0] cordic_ys_s0 = $signed(cordic_y) >>> cordic_shift_s0;
  /* verilator lint_on UNUSEDSIGNAL */

  reg signed [NORM_W-1:0] cordic_u_s1;
  reg signed [NORM_W-1:0] cordic_v_s1;

  always @(posedge clk) begin
    cordic_u_s1 <= cordic_xs_s0[NORM_W-1:0];
    cordic_v_s1 <= cordic_ys_s0[NORM_W-1:0];
  end

  // fold into the right half plane
  wire signed [PART_W-1:0] cordic_u_ext_s1 = {
    {(PART_W - NORM_W) {cordic_u_s1[NORM_W-1]}}, cordic_u_s1
  };
  wire signed [PART_W-1:0] cordic_v_ext_s1 = {
    {(PART_W - NORM_W) {cordic_v_s1[NORM_W-1]}}, cordic_v_s1
  };
  wire cordic_left_s1 = cordic_u_s1[NORM_W-1];

  // The angle is summed once from the directions of all iterations, which
  // the stages carry in place of a running angle. Bit i is set when
  // iteration i turns by +C_i, and the top bit marks the fold.
  function [ANGLE_W-1:0] angle_of;
    input [ITERATIONS:0] dirs;
    integer step;
    begin
      angle_of = (dirs[ITERATIONS] ? ANGLE_HALF : {ANGLE_W{1'b0}}) - sum_of_steps(ITERATIONS);
      for (step = 0; step < ITERATIONS; step = step + 1) begin
        if (dirs[step]) begin
          angle_of = angle_of + (atan_step(step) << 1);
        end
      end
    end
  endfunction

  function [ANGLE_W-1:0] sum_of_steps;
    input integer count;
    integer step;
    begin
      sum_of_steps = {ANGLE_W{1'b0}};
      for (step = 0; step < count; step = step + 1) begin
        sum_of_steps = sum_of_steps + atan_step(step);
      end
    end
  endfunction

  reg signed [PART_W-1:0] cordic_px[0:4];
  reg signed [PART_W-1:0] cordic_py[0:4];
  reg [ITERATIONS:0] cordic_pd[0:4];
  reg [ANGLE_W-1:0] cordic_angle_q;

  always @(posedge clk) begin
    cordic_px[0] <= cordic_left_s1 ? -cordic_u_ext_s1 : cordic_u_ext_s1;
    cordic_py[0] <= cordic_left_s1 ? -cordic_v_ext_s1 : cordic_v_ext_s1;
    cordic_pd[0] <= {cordic_left_s1, {ITERATIONS{1'b0}}};
  end

  // two iterations per stage
  genvar stage;
  generate
    for (stage = 0; stage < 5; stage = stage + 1) begin : g_stage
      localparam integer FIRST = 2 * stage;
      localparam integer SECOND = 2 * stage + 1;

      wire cordic_up_a = ~cordic_py[stage][PART_W-1];
      wire signed [PART_W-1:0] cordic_ya = cordic_up_a ?
          cordic_py[stage] - (cordic_px[stage] >>> FIRST) :
          cordic_py[stage] + (cordic_px[stage] >>> FIRST);

      wire cordic_up_b = ~cordic_ya[PART_W-1];
      wire [ITERATIONS:0] cordic_dirs = cordic_pd[stage] |
          ({{(ITERATIONS - 1) {1'b0}}, cordic_up_b, cordic_up_a} << FIRST);

      if (stage < 4) begin : g_next
        wire signed [PART_W-1:0] cordic_xa = cordic_up_a ?
            cordic_px[stage] + (cordic_py[stage] >>> FIRST) :
            cordic_px[stage] - (cordic_py[stage] >>> FIRST);
        wire signed [PART_W-1:0] cordic_xb = cordic_up_b ?
            cordic_xa + (cordic_ya >>> SECOND) : cordic_xa - (cordic_ya >>> SECOND);
        wire signed [PART_W-1:0] cordic_yb = cordic_up_b ?
            cordic_ya - (cordic_xa >>> SECOND) : cordic_ya + (cordic_xa >>> SECOND);

        always @(posedge clk) begin
          cordic_px[stage+1] <= cordic_xb;
          cordic_py[stage+1] <= cordic_yb;
          cordic_pd[stage+1] <= cordic_dirs;
        end
      end else begin : g_last
        always @(posedge clk) begin
          cordic_angle_q <= angle_of(cordic_dirs);
        end
      end
    end
  endgenerate

  assign cordic_angle = cordic_angle_q;

endmodule
