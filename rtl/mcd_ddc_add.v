module mcd_ddc_add #(
    parameter integer W = 32
) (
    add_a,
    add_b,
    add_carry,
    add_sum
);

  input wire [W-1:0] add_a;
  input wire [W-1:0] add_b;
  input wire add_carry;
  output wire [W-1:0] add_sum;

  // ripple carry, because the adders of the tuner have most of a cycle to
  // spare and a prefix adder takes about twice the cells
  wire [W-1:0] add_chain;
  wire [W-1:0] add_half = add_a ^ add_b;

  assign add_chain[0] = add_carry;
  assign add_sum = add_half ^ add_chain;

  genvar bit_index;
  generate
    for (bit_index = 1; bit_index < W; bit_index = bit_index + 1) begin : g_carry
      assign add_chain[bit_index] = (add_a[bit_index-1] & add_b[bit_index-1]) |
          (add_half[bit_index-1] & add_chain[bit_index-1]);
    end
  endgenerate

endmodule
