module mcd_chflt_round #(
    parameter integer W = 40,
    parameter integer FRAC = 18,
    parameter integer OUT_W = 18
) (
    sum,
    y
);

  /* verilator lint_off UNUSEDSIGNAL */
  input wire [W-1:0] sum;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [OUT_W-1:0] y;

  localparam integer SHIFTED_W = W - FRAC;

  // the sum already holds the rounding constant 2^(FRAC - 1), so the floor
  // of the shift rounds half up
  wire [SHIFTED_W-1:0] shifted = sum[W-1:FRAC];
  wire sign = shifted[SHIFTED_W-1];
  wire fits = (shifted[SHIFTED_W-1:OUT_W-1] == {(SHIFTED_W - OUT_W + 1) {sign}});

  assign y = fits ? shifted[OUT_W-1:0] : {sign, {(OUT_W - 1) {!sign}}};

endmodule
