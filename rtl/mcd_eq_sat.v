module mcd_eq_sat #(
    parameter integer IW = 20,
    parameter integer OW = 16
) (
    sat_in,
    sat_out
);

  input wire [IW-1:0] sat_in;
  output wire [OW-1:0] sat_out;

  wire sat_sign = sat_in[IW-1];
  wire sat_fits = (sat_in[IW-1:OW-1] == {(IW - OW + 1) {1'b0}}) ||
      (sat_in[IW-1:OW-1] == {(IW - OW + 1) {1'b1}});

  assign sat_out = sat_fits ? sat_in[OW-1:0] :
      sat_sign ? {1'b1, {(OW - 1) {1'b0}}} : {1'b0, {(OW - 1) {1'b1}}};

endmodule
