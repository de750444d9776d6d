module mcd_tim_farrow #(
    parameter integer SW = 18,
    parameter integer FW = 13,
    parameter integer ZW = 38,
    parameter integer DW = 20
) (
    input wire clk,
    input wire rst_n,

    // delay line and newest sample, cycle 1
    input wire [SW-1:0] x0_s1,
    input wire [SW-1:0] x1_s1,
    input wire [SW-1:0] x2_s1,
    input wire [SW-1:0] x3_s1,

    // fractional interval and its powers
    input wire [11:0] mu_s3,
    input wire [11:0] mu2_s3,
    input wire [11:0] mu3_s4,

    // previous on-time output for the gardner difference
    input wire [SW-1:0] prev_s4,

    // interpolant in cycle 5 and registered in cycle 6
    output wire [SW-1:0] y_s5,
    output reg  [SW-1:0] y_s6,
    output reg  [DW-1:0] d_s6
);

  localparam integer CW = SW + 4;
  localparam [FW-1:0] ROUND_HALF = 1 << (FW - 1);
  localparam [FW-1:0] ROUND_DIFF = (1 << (FW - 1)) - 1;

  wire signed [CW-1:0] x0 = {{(CW - SW) {x0_s1[SW-1]}}, x0_s1};
  wire signed [CW-1:0] x1 = {{(CW - SW) {x1_s1[SW-1]}}, x1_s1};
  wire signed [CW-1:0] x2 = {{(CW - SW) {x2_s1[SW-1]}}, x2_s1};
  wire signed [CW-1:0] x3 = {{(CW - SW) {x3_s1[SW-1]}}, x3_s1};

  // first coefficient sums
  wire signed [CW-1:0] c1_n = x2 - x0;
  wire signed [CW-1:0] b_n = x1 - x2;
  wire signed [CW-1:0] f_n = x3 - x0;
  wire signed [CW-1:0] g_n = (x0 <<< 1) + (x2 <<< 2);
  wire signed [CW-1:0] h_n = (x1 <<< 2) + x1;

  reg signed  [CW-1:0] c1_s2;
  reg signed  [CW-1:0] b_s2;
  reg signed  [CW-1:0] f_s2;
  reg signed  [CW-1:0] g_s2;
  reg signed  [CW-1:0] h_s2;
  reg signed  [SW-1:0] x1_s2;
  reg signed  [CW-1:0] x3_s2;

  always @(posedge clk) begin
    c1_s2 <= c1_n;
    b_s2  <= b_n;
    f_s2  <= f_n;
    g_s2  <= g_n;
    h_s2  <= h_n;
    x1_s2 <= x1_s1;
    x3_s2 <= x3;
  end

  // coefficients c2 and c3
  reg signed [CW-1:0] c1_s3;
  reg signed [CW-1:0] c2_s3;
  reg signed [CW-1:0] c3_s3;
  reg signed [SW-1:0] x1_s3;

  always @(posedge clk) begin
    c1_s3 <= c1_s2;
    c2_s3 <= g_s2 - h_s2 - x3_s2;
    c3_s3 <= (b_s2 <<< 1) + b_s2 + f_s2;
    x1_s3 <= x1_s2;
  end

  // first products
  wire signed [  12:0] mu_sx = {1'b0, mu_s3};
  wire signed [  12:0] mu2_sx = {1'b0, mu2_s3};
  wire signed [  12:0] mu3_sx = {1'b0, mu3_s4};

  reg signed  [ZW-1:0] t1_s4;
  reg signed  [ZW-1:0] t2_s4;
  reg signed  [CW-1:0] c3_s4;
  reg signed  [SW-1:0] x1_s4;

  always @(posedge clk) begin
    t1_s4 <= c1_s3 * mu_sx;
    t2_s4 <= c2_s3 * mu2_sx;
    c3_s4 <= c3_s3;
    x1_s4 <= x1_s3;
  end

  // cubic product and folded partial sums
  wire signed [  SW:0] prev_diff = $signed(prev_s4) - x1_s4;
  wire signed [ZW-1:0] base_y = {{(ZW - SW - FW) {x1_s4[SW-1]}}, x1_s4, ROUND_HALF};
  wire signed [ZW-1:0] base_d = {{(ZW - SW - 1 - FW) {prev_diff[SW]}}, prev_diff, ROUND_DIFF};

  reg signed  [ZW-1:0] t3_s5;
  reg signed  [ZW-1:0] sum_y_s5;
  reg signed  [ZW-1:0] sum_d_s5;

  always @(posedge clk) begin
    t3_s5 <= c3_s4 * mu3_sx;
    sum_y_s5 <= base_y + t1_s4 + t2_s4;
    sum_d_s5 <= base_d - t1_s4 - t2_s4;
  end

  // final sums, rounding and saturation
  // fraction bits are rounded off, and d fits 20 bits
  // verilator lint_off UNUSEDSIGNAL
  wire signed [ZW-1:0] yu_full = sum_y_s5 + t3_s5;
  wire signed [ZW-1:0] d_full = sum_d_s5 - t3_s5;
  wire signed [ZW-FW-1:0] yu = yu_full[ZW-1:FW];
  wire signed [ZW-FW-1:0] d_n = d_full[ZW-1:FW];
  // verilator lint_on UNUSEDSIGNAL

  localparam signed [ZW-FW-1:0] Y_MAX = (1 <<< (SW - 1)) - 1;
  localparam signed [ZW-FW-1:0] Y_MIN = -(1 <<< (SW - 1));

  assign y_s5 = (yu > Y_MAX) ? Y_MAX[SW-1:0] : (yu < Y_MIN) ? Y_MIN[SW-1:0] : yu[SW-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      y_s6 <= {SW{1'b0}};
      d_s6 <= {DW{1'b0}};
    end else begin
      y_s6 <= y_s5;
      d_s6 <= d_n[DW-1:0];
    end
  end

endmodule
