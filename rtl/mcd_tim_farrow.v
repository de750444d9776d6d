module mcd_tim_farrow #(
    parameter integer SW   = 18,
    parameter integer MU_W = 10,
    parameter integer FW   = 7,
    parameter integer DROP = 4,
    parameter integer ZW   = 30,
    parameter integer DW   = 20
) (
    clk,
    rst_n,
    x0_s1,
    x1_s1,
    x2_s1,
    x3_s1,
    mu_s3,
    mu2_s3,
    mu3_s4,
    p_s4,
    y_s5,
    d_s5,
    y_s6,
    d_s6
);

  input wire clk;
  input wire rst_n;

  // delay line and newest sample, cycle 1
  input wire [SW-1:0] x0_s1;
  input wire [SW-1:0] x1_s1;
  input wire [SW-1:0] x2_s1;
  input wire [SW-1:0] x3_s1;

  // fractional interval and its powers
  input wire [MU_W-1:0] mu_s3;
  input wire [MU_W-1:0] mu2_s3;
  input wire [MU_W-1:0] mu3_s4;

  // stored value for the band-edge difference
  input wire [DW-1:0] p_s4;

  // interpolant and difference in cycle 5, registered in cycle 6
  output wire [SW-1:0] y_s5;
  output wire [DW-1:0] d_s5;
  output reg [SW-1:0] y_s6;
  output reg [DW-1:0] d_s6;

  localparam integer CW = SW + 4;
  localparam integer DIFF_W = SW + 1;
  localparam integer MULT5_W = SW + 3;
  localparam integer C3_W = SW + 3;
  localparam [FW-1:0] ROUND_HALF = 1 << (FW - 1);
  localparam [FW-1:0] ROUND_ALL = (1 << FW) - 1;

  wire signed [     CW-1:0] x0 = {{(CW - SW) {x0_s1[SW-1]}}, x0_s1};
  wire signed [     CW-1:0] x1 = {{(CW - SW) {x1_s1[SW-1]}}, x1_s1};
  wire signed [     CW-1:0] x2 = {{(CW - SW) {x2_s1[SW-1]}}, x2_s1};
  wire signed [     CW-1:0] x3 = {{(CW - SW) {x3_s1[SW-1]}}, x3_s1};

  // first coefficient sums; the bits above each register width are sign copies
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [     CW-1:0] c1_n = x2 - x0;
  wire signed [     CW-1:0] b_n = x1 - x2;
  wire signed [     CW-1:0] f_n = x3 - x0;
  wire signed [     CW-1:0] g_n = (x0 <<< 1) + (x2 <<< 2);
  wire signed [     CW-1:0] h_n = (x1 <<< 2) + x1;
  /* verilator lint_on UNUSEDSIGNAL */

  // each register holds only the width of its exact value
  reg signed  [ DIFF_W-1:0] c1_s2;
  reg signed  [ DIFF_W-1:0] b_s2;
  reg signed  [ DIFF_W-1:0] f_s2;
  reg signed  [MULT5_W-1:0] g_s2;
  reg signed  [MULT5_W-1:0] h_s2;
  reg signed  [     SW-1:0] x1_s2;
  reg signed  [     SW-1:0] x3_s2;

  always @(posedge clk) begin
    c1_s2 <= c1_n[DIFF_W-1:0];
    b_s2  <= b_n[DIFF_W-1:0];
    f_s2  <= f_n[DIFF_W-1:0];
    g_s2  <= g_n[MULT5_W-1:0];
    h_s2  <= h_n[MULT5_W-1:0];
    x1_s2 <= x1_s1;
    x3_s2 <= x3_s1;
  end

  // coefficients c2 and c3
  reg signed [DIFF_W-1:0] c1_s3;
  reg signed [CW-1:0] c2_s3;
  reg signed [C3_W-1:0] c3_s3;
  reg signed [SW-1:0] x1_s3;

  wire signed [CW-1:0] g_ext = {{(CW - MULT5_W) {g_s2[MULT5_W-1]}}, g_s2};
  wire signed [CW-1:0] h_ext = {{(CW - MULT5_W) {h_s2[MULT5_W-1]}}, h_s2};
  wire signed [CW-1:0] x3_ext = {{(CW - SW) {x3_s2[SW-1]}}, x3_s2};
  wire signed [C3_W-1:0] b_ext = {{(C3_W - DIFF_W) {b_s2[DIFF_W-1]}}, b_s2};
  wire signed [C3_W-1:0] f_ext = {{(C3_W - DIFF_W) {f_s2[DIFF_W-1]}}, f_s2};

  always @(posedge clk) begin
    c1_s3 <= c1_s2;
    c2_s3 <= g_ext - h_ext - x3_ext;
    c3_s3 <= (b_ext <<< 1) + b_ext + f_ext;
    x1_s3 <= x1_s2;
  end

  // first products, each without its lowest DROP bits
  wire signed [MU_W:0] mu_sx = {1'b0, mu_s3};
  wire signed [MU_W:0] mu2_sx = {1'b0, mu2_s3};
  wire signed [MU_W:0] mu3_sx = {1'b0, mu3_s4};

  localparam integer PROD_W = CW + MU_W + 1;

  // verilator lint_off UNUSEDSIGNAL
  wire signed [PROD_W-1:0] p1_n;
  wire signed [PROD_W-1:0] p2_n;
  // verilator lint_on UNUSEDSIGNAL

  mcd_mul_booth #(
      .A_W  (DIFF_W),
      .B_W  (MU_W + 1),
      .OUT_W(PROD_W)
  ) u_mul_1 (
      .a   (c1_s3),
      .b   (mu_sx),
      .prod(p1_n)
  );

  mcd_mul_booth #(
      .A_W  (CW),
      .B_W  (MU_W + 1),
      .OUT_W(PROD_W)
  ) u_mul_2 (
      .a   (c2_s3),
      .b   (mu2_sx),
      .prod(p2_n)
  );


  reg signed  [    ZW-1:0] t1_s4;
  reg signed  [    ZW-1:0] t2_s4;
  reg signed  [  C3_W-1:0] c3_s4;
  reg signed  [    SW-1:0] x1_s4;

  // verilator lint_off UNUSEDSIGNAL
  wire signed [PROD_W-1:0] p3_n;
  // verilator lint_on UNUSEDSIGNAL

  mcd_mul_booth #(
      .A_W  (C3_W),
      .B_W  (MU_W + 1),
      .OUT_W(PROD_W)
  ) u_mul_3 (
      .a   (c3_s4),
      .b   (mu3_sx),
      .prod(p3_n)
  );

  always @(posedge clk) begin
    t1_s4 <= {{(ZW - PROD_W + DROP) {p1_n[PROD_W-1]}}, p1_n[PROD_W-1:DROP]};
    t2_s4 <= {{(ZW - PROD_W + DROP) {p2_n[PROD_W-1]}}, p2_n[PROD_W-1:DROP]};
    c3_s4 <= c3_s3;
    x1_s4 <= x1_s3;
  end

  // cubic product and the partial sum of yu
  wire signed [ZW-1:0] base_y = {{(ZW - SW - FW) {x1_s4[SW-1]}}, x1_s4, ROUND_HALF};

  reg signed  [ZW-1:0] t3_s5;
  reg signed  [ZW-1:0] sum_y_s5;
  reg signed  [DW-1:0] p_s5;

  always @(posedge clk) begin
    t3_s5 <= {{(ZW - PROD_W + DROP) {p3_n[PROD_W-1]}}, p3_n[PROD_W-1:DROP]};
    sum_y_s5 <= base_y + t1_s4 + t2_s4;
    p_s5 <= p_s4;
  end

  // final sums, rounding and saturation
  // p - yu = ((p - x1) 2^FW + 2^FW - 1 - 2^(FW-1) - t) >>> FW reuses the partial
  // sum of yu, so the difference needs no adder ahead of it
  wire signed [ZW-1:0] base_d = {{(ZW - DW - FW) {p_s5[DW-1]}}, p_s5, ROUND_ALL};
  // fraction bits are rounded off
  // verilator lint_off UNUSEDSIGNAL
  wire signed [ZW-1:0] yu_full = sum_y_s5 + t3_s5;
  wire signed [ZW-1:0] d_full = base_d - sum_y_s5 - t3_s5;
  // verilator lint_on UNUSEDSIGNAL
  wire signed [ZW-FW-1:0] yu = yu_full[ZW-1:FW];
  wire signed [ZW-FW-1:0] d_n = d_full[ZW-1:FW];

  localparam signed [ZW-FW-1:0] Y_MAX = (1 <<< (SW - 1)) - 1;
  localparam signed [ZW-FW-1:0] Y_MIN = -(1 <<< (SW - 1));
  localparam signed [ZW-FW-1:0] D_MAX = (1 <<< (DW - 1)) - 1;
  localparam signed [ZW-FW-1:0] D_MIN = -(1 <<< (DW - 1));

  assign y_s5 = (yu > Y_MAX) ? Y_MAX[SW-1:0] : (yu < Y_MIN) ? Y_MIN[SW-1:0] : yu[SW-1:0];
  assign d_s5 = (d_n > D_MAX) ? D_MAX[DW-1:0] : (d_n < D_MIN) ? D_MIN[DW-1:0] : d_n[DW-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      y_s6 <= {SW{1'b0}};
      d_s6 <= {DW{1'b0}};
    end else begin
      y_s6 <= y_s5;
      d_s6 <= d_s5;
    end
  end

endmodule
