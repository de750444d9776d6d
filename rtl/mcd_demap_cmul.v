module mcd_demap_cmul #(
    parameter integer IW = 14,
    parameter integer OW = 30,
    parameter integer K = 1,
    parameter integer SIGNED = 1
) (
    cmul_in,
    cmul_out
);

  input wire [IW-1:0] cmul_in;
  output wire [OW-1:0] cmul_out;

  localparam integer KW = 20;

  // canonical signed digits of the constant, so that a run of ones costs one
  // add and one subtract instead of an add per bit
  function integer csd_digits;
    input integer value;
    input integer negative;
    integer rest;
    integer b;
    begin
      csd_digits = 0;
      rest = value;
      for (b = 0; b < KW; b = b + 1) begin
        if (rest[0]) begin
          if (rest[1]) begin
            csd_digits = csd_digits | ((negative != 0) ? (1 << b) : 0);
            rest = rest + 1;
          end else begin
            csd_digits = csd_digits | ((negative != 0) ? 0 : (1 << b));
            rest = rest - 1;
          end
        end
        rest = rest >>> 1;
      end
    end
  endfunction

  localparam integer POS = csd_digits(K, 0);
  localparam integer NEG = csd_digits(K, 1);

  wire [OW-1:0] cmul_ext = (SIGNED != 0) ? {{(OW - IW) {cmul_in[IW-1]}}, cmul_in} :
      {{(OW - IW) {1'b0}}, cmul_in};
  wire [OW-1:0] cmul_sum[0:KW];

  assign cmul_sum[0] = {OW{1'b0}};

  genvar b;
  generate
    for (b = 0; b < KW; b = b + 1) begin : g_digit
      if (POS[b]) begin : g_add
        assign cmul_sum[b+1] = cmul_sum[b] + (cmul_ext << b);
      end else if (NEG[b]) begin : g_sub
        assign cmul_sum[b+1] = cmul_sum[b] - (cmul_ext << b);
      end else begin : g_skip
        assign cmul_sum[b+1] = cmul_sum[b];
      end
    end
  endgenerate

  assign cmul_out = cmul_sum[KW];

endmodule
