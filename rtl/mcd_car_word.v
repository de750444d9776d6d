module mcd_car_word (
    word_fine,
    word_m,
    word_coarse
);

  `include "mcd_car_defs.vh"

  input wire [CAR_FINE_W-1:0] word_fine;
  input wire [CAR_ORDER_W-1:0] word_m;
  output wire [CAR_COPY_W-1:0] word_coarse;

  wire [CAR_COPY_W-1:0] word_wide = {
    {(CAR_COPY_W - CAR_FINE_W) {word_fine[CAR_FINE_W-1]}}, word_fine
  };

  // minus f in 2^-32 cycles per item
  assign word_coarse = -(word_wide << (5'd15 -{3'd0, word_m}));

endmodule
