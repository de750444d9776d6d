module mcd_mul_booth #(
    parameter integer A_W   = 19,
    parameter integer B_W   = 15,
    parameter integer OUT_W = 32
) (
    a,
    b,
    prod
);

  input wire [A_W-1:0] a;
  input wire [B_W-1:0] b;
  output wire [OUT_W-1:0] prod;

  // signed product a x b modulo 2^OUT_W, with b recoded to radix-4 booth
  // digits, so it takes half the partial-product rows of an array multiplier
  localparam integer ROWS = (B_W + 1) / 2;
  localparam integer RW = A_W + 1;

  // each row is offset by 2^A_W to drop its sign extension, and the sum of
  // the offsets is taken back once
  function [63:0] offset_sum(input integer rows);
    integer index;
    begin
      offset_sum = 64'd0;
      for (index = 0; index < rows; index = index + 1) begin
        offset_sum = offset_sum + (64'd1 << (A_W + 2 * index));
      end
    end
  endfunction

  localparam [63:0] OFFSET_SUM = offset_sum(ROWS);
  localparam [63:0] CORRECTION = ~OFFSET_SUM + 64'd1;

  // the top sign bit is read only when B_W is odd
  /* verilator lint_off UNUSEDSIGNAL */
  wire [B_W+1:0] b_ext = {b[B_W-1], b, 1'b0};
  /* verilator lint_on UNUSEDSIGNAL */

  genvar row;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      wire [2:0] bits = b_ext[2*row+:3];
      wire neg = bits[2] && !(bits[1] && bits[0]);
      wire one = bits[1] ^ bits[0];
      wire two = (bits == 3'b100) || (bits == 3'b011);
      wire [RW-1:0] magnitude = two ? {a, 1'b0} : (one ? {a[A_W-1], a} : {RW{1'b0}});
      wire [RW-1:0] signed_row = neg ? ~magnitude : magnitude;
      wire [RW-1:0] offset_row = {!signed_row[RW-1], signed_row[RW-2:0]};
      wire [OUT_W-1:0] term;
      wire [OUT_W-1:0] carry = {{(OUT_W - 1) {1'b0}}, neg} << (2 * row);
      wire [OUT_W-1:0] sum;

      if (OUT_W > RW) begin : g_wide
        assign term = {{(OUT_W - RW) {1'b0}}, offset_row} << (2 * row);
      end else begin : g_narrow
        assign term = offset_row[OUT_W-1:0] << (2 * row);
      end

      if (row == 0) begin : g_first
        assign sum = CORRECTION[OUT_W-1:0] + term + carry;
      end else begin : g_next
        assign sum = g_row[row-1].sum + term + carry;
      end
    end
  endgenerate

  assign prod = g_row[ROWS-1].sum;

endmodule
