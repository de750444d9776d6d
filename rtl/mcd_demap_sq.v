module mcd_demap_sq #(
    parameter integer W = 14,
    parameter integer LANES = 1
) (
    sq_in,
    sq_out
);

  input wire [LANES*W-1:0] sq_in;
  output wire [LANES*2*W-1:0] sq_out;

  // each cross product a_i a_j appears twice in a plain multiplier, so it is
  // taken once here at double weight, which halves the partial products
  genvar ln;
  genvar b;
  generate
    for (ln = 0; ln < LANES; ln = ln + 1) begin : g_lane
      wire [W-1:0] sq_value = sq_in[ln*W+:W];
      wire [2*W-1:0] sq_sum[0:W];

      assign sq_sum[0] = {2 * W{1'b0}};

      for (b = 0; b < W; b = b + 1) begin : g_row
        wire [2*W-1:0] sq_cross;
        wire [2*W-1:0] sq_diag = {{(2 * W - 1) {1'b0}}, sq_value[b]} << (2 * b);

        // the top bit has no bits above it, and its shift would pass the width
        if (b < W - 1) begin : g_cross
          wire [2*W-2*b-3:0] sq_upper = {{(W - b - 1) {1'b0}}, sq_value[W-1:b+1]};

          assign sq_cross = sq_value[b] ? {sq_upper, {(2 * b + 2) {1'b0}}} : {2 * W{1'b0}};
        end else begin : g_top
          assign sq_cross = {2 * W{1'b0}};
        end

        assign sq_sum[b+1] = sq_sum[b] + sq_cross + sq_diag;
      end

      assign sq_out[ln*2*W+:2*W] = sq_sum[W];
    end
  endgenerate

endmodule
