module mcd_chflt_round #(
    parameter integer W = 40,
    parameter integer FRAC = 18,
    parameter integer OUT_W = 18
) (
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [    W-1:0] sum,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [OUT_W-1:0] y
);

  localparam integer SHIFTED_W = W - FRAC;

  // half up: add one at the last dropped bit, the bits below it only
  // decide ties downwards and are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SHIFTED_W:0] half_up = sum[W-1:FRAC-1] + {{SHIFTED_W{1'b0}}, 1'b1};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SHIFTED_W-1:0] shifted = half_up[SHIFTED_W:1];
  wire sign = shifted[SHIFTED_W-1];
  wire fits = (shifted[SHIFTED_W-1:OUT_W-1] == {(SHIFTED_W - OUT_W + 1) {sign}});

  assign y = fits ? shifted[OUT_W-1:0] : {sign, {(OUT_W - 1) {!sign}}};

endmodule
