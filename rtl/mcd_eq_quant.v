module mcd_eq_quant #(
    parameter integer IW = 16
) (
    quant_in,
    quant_code
);

  `include "mcd_eq_defs.vh"

  input wire [IW-1:0] quant_in;
  output wire [MCD_EQ_QW-1:0] quant_code;

  // thresholds at 0.75 of each power of two round in the log domain, and the
  // signed compares need no absolute value
  reg [MCD_EQ_QLEVEL_W-1:0] quant_level;
  integer quant_value;
  integer quant_thresh;
  integer lv;

  always @(*) begin
    quant_value = {{(32 - IW) {quant_in[IW-1]}}, quant_in};
    quant_level = {MCD_EQ_QLEVEL_W{1'b0}};
    for (lv = 1; lv <= MCD_EQ_QLEVELS; lv = lv + 1) begin
      quant_thresh = MCD_EQ_QTHRESH_ONE << (lv - 1);
      if ((quant_value >= quant_thresh) || (quant_value <= -quant_thresh)) begin
        quant_level = lv[MCD_EQ_QLEVEL_W-1:0];
      end
    end
  end

  assign quant_code = {quant_in[IW-1], quant_level};

endmodule
