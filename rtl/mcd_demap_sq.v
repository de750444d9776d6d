module mcd_demap_sq #(
    parameter integer W = 14
) (
    input  wire [  W-1:0] sq_in,
    output wire [2*W-1:0] sq_out
);

  // each cross product a_i a_j appears twice in a plain multiplier, so it is
  // taken once here at double weight, which halves the partial products
  wire [2*W-1:0] sq_in_ext = {{W{1'b0}}, sq_in};
  wire [2*W-1:0] sq_sum[0:W];

  assign sq_sum[0] = {2 * W{1'b0}};

  genvar b;
  generate
    for (b = 0; b < W; b = b + 1) begin : g_row
      wire [2*W-1:0] sq_cross = sq_in[b] ? (sq_in_ext >> (b + 1)) << (2 * b + 2) : {2 * W{1'b0}};
      wire [2*W-1:0] sq_diag = {{(2 * W - 1) {1'b0}}, sq_in[b]} << (2 * b);

      assign sq_sum[b+1] = sq_sum[b] + sq_cross + sq_diag;
    end
  endgenerate

  assign sq_out = sq_sum[W];

endmodule
