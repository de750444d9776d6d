module mcd_ddc_cic (
    clk,
    rst_n,
    cic_vld,
    cic_flush,
    cic_dec,
    cic_shift,
    cic_in_i,
    cic_in_q,
    cic_out_vld,
    cic_out_i,
    cic_out_q
);

  `include "mcd_defs.vh"
  `include "mcd_ddc_defs.vh"

  input wire clk;
  input wire rst_n;

  input wire cic_vld;
  input wire cic_flush;
  input wire cic_dec;
  input wire [MCD_DDC_SHIFT_W-1:0] cic_shift;
  input wire [MCD_DDC_MIX_W-1:0] cic_in_i;
  input wire [MCD_DDC_MIX_W-1:0] cic_in_q;

  output reg cic_out_vld;
  output reg [MCD_SW-1:0] cic_out_i;
  output reg [MCD_SW-1:0] cic_out_q;

  localparam integer INTEGRATORS = 5;
  localparam integer PIPE = MCD_DDC_CIC_LATENCY;
  localparam integer W = MCD_DDC_CIC_W;
  localparam integer PARTS = 2;

  // lsb kept at the input of each of the ten stages
  function integer prune;
    input integer stage;
    begin
      case (stage)
        1: prune = MCD_DDC_PRUNE_1;
        2: prune = MCD_DDC_PRUNE_2;
        3: prune = MCD_DDC_PRUNE_3;
        4: prune = MCD_DDC_PRUNE_4;
        5: prune = MCD_DDC_PRUNE_5;
        6: prune = MCD_DDC_PRUNE_6;
        7: prune = MCD_DDC_PRUNE_7;
        8: prune = MCD_DDC_PRUNE_8;
        9: prune = MCD_DDC_PRUNE_9;
        default: prune = MCD_DDC_PRUNE_10;
      endcase
    end
  endfunction

  localparam integer L6 = prune(6);
  localparam integer L7 = prune(7);
  localparam integer L8 = prune(8);
  localparam integer L9 = prune(9);
  localparam integer L10 = prune(10);
  localparam integer ROUND_BIT = MCD_DDC_CIC_OUT_LSB - 1 - L10;

  // pipeline controls, index k feeds register stage k + 1
  reg  [PIPE-1:1] cic_vld_q;
  reg  [PIPE-1:1] cic_flush_q;
  reg  [PIPE-1:1] cic_dec_q;
  wire [PIPE-1:0] cic_vld_at = {cic_vld_q, cic_vld};
  wire [PIPE-1:0] cic_flush_at = {cic_flush_q, cic_flush};
  wire [PIPE-1:0] cic_dec_at = {cic_dec_q, cic_dec};

  // past the integrators only decimation samples travel on
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cic_vld_q   <= {(PIPE - 1) {1'b0}};
      cic_out_vld <= 1'b0;
    end else begin
      cic_vld_q <= {
        cic_vld_at[PIPE-2:INTEGRATORS] & cic_dec_at[PIPE-2:INTEGRATORS], cic_vld_at[INTEGRATORS-1:0]
      };
      cic_out_vld <= cic_vld_at[PIPE-1] & cic_dec_at[PIPE-1];
    end
  end

  always @(posedge clk) begin
    cic_flush_q <= cic_flush_at[PIPE-2:0];
    cic_dec_q   <= cic_dec_at[PIPE-2:0];
  end

  wire [PARTS*MCD_DDC_MIX_W-1:0] cic_in = {cic_in_q, cic_in_i};
  wire [PARTS*MCD_SW-1:0] cic_out;

  always @(posedge clk) begin
    cic_out_i <= cic_out[0+:MCD_SW];
    cic_out_q <= cic_out[MCD_SW+:MCD_SW];
  end

  genvar j;
  genvar p;
  generate
    for (p = 0; p < PARTS; p = p + 1) begin : g_part
      // integrator outputs as 47-bit values with the pruned bits zero, which
      // leaves the pruned bits unread
      /* verilator lint_off UNUSEDSIGNAL */
      wire [(INTEGRATORS+1)*W-1:0] cic_value;

      // gain normalization shift ahead of the first integrator. Every
      // integrator adds zero in a cycle without a sample instead of holding
      // through an enable, which costs one gate per bit instead of a mux.
      wire [MCD_DDC_MIX_W-1:0] cic_part = cic_in[p*MCD_DDC_MIX_W+:MCD_DDC_MIX_W];
      wire [MCD_DDC_MIX_W-1:0] cic_gated = cic_part & {MCD_DDC_MIX_W{cic_vld}};
      wire signed [W-1:0] cic_wide = {
        {(W - MCD_DDC_MIX_W) {cic_gated[MCD_DDC_MIX_W-1]}}, cic_gated
      };
      /* verilator lint_on UNUSEDSIGNAL */
      assign cic_value[0+:W] = cic_wide <<< cic_shift;

      for (j = 1; j <= INTEGRATORS; j = j + 1) begin : g_int
        localparam integer LSB = prune(j);
        wire [W-1:LSB] cic_int_in = cic_value[(j-1)*W+LSB+:W-LSB];
        reg  [W-1:LSB] cic_int_q;
        wire [W-1:LSB] cic_int_add;

        // a flushing sample starts the sum from zero
        wire [W-1:LSB] cic_int_prev = cic_flush_at[j-1] ? {(W - LSB) {1'b0}} : cic_int_q;

        if (j == 1) begin : g_first
          assign cic_int_add = cic_int_in;
        end else begin : g_next
          assign cic_int_add = cic_int_in & {(W - LSB) {cic_vld_at[j-1]}};
        end

        wire [W-1:LSB] cic_int_sum;

        mcd_ddc_add #(
            .W(W - LSB)
        ) u_int_add (
            .add_a(cic_int_prev),
            .add_b(cic_int_add),
            .add_carry(1'b0),
            .add_sum(cic_int_sum)
        );

        always @(posedge clk) begin
          cic_int_q <= cic_int_sum;
        end

        if (LSB > 0) begin : g_low
          assign cic_value[j*W+:W] = {cic_int_q, {LSB{1'b0}}};
        end else begin : g_full
          assign cic_value[j*W+:W] = cic_int_q;
        end
      end

      // combs 6 and 7
      reg  [W-1:L6] cic_d6_q;
      reg  [W-1:L7] cic_d7_q;
      reg  [W-1:L8] cic_w7_q;
      wire          cic_en6 = cic_vld_at[5] & cic_dec_at[5];
      wire [W-1:L6] cic_in6 = cic_value[INTEGRATORS*W+L6+:W-L6];
      wire [W-1:L6] cic_d6 = cic_flush_at[5] ? {(W - L6) {1'b0}} : cic_d6_q;
      wire [W-1:L7] cic_d7 = cic_flush_at[5] ? {(W - L7) {1'b0}} : cic_d7_q;
      /* verilator lint_off UNUSEDSIGNAL */
      wire [W-1:L6] cic_w6;
      wire [W-1:L7] cic_w7;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [W-1:L7] cic_in7 = cic_w6[W-1:L7];

      mcd_ddc_add #(
          .W(W - L6)
      ) u_comb6 (
          .add_a(cic_in6),
          .add_b(~cic_d6),
          .add_carry(1'b1),
          .add_sum(cic_w6)
      );

      mcd_ddc_add #(
          .W(W - L7)
      ) u_comb7 (
          .add_a(cic_in7),
          .add_b(~cic_d7),
          .add_carry(1'b1),
          .add_sum(cic_w7)
      );

      always @(posedge clk) begin
        if (cic_en6) begin
          cic_d6_q <= cic_in6;
          cic_d7_q <= cic_in7;
        end
        cic_w7_q <= cic_w7[W-1:L8];
      end

      // combs 8 and 9
      reg  [W-1:L8] cic_d8_q;
      reg  [W-1:L9] cic_d9_q;
      reg  [W-1:L9] cic_w9_q;
      wire          cic_en8 = cic_vld_at[6] & cic_dec_at[6];
      wire [W-1:L8] cic_in8 = cic_w7_q;
      wire [W-1:L8] cic_d8 = cic_flush_at[6] ? {(W - L8) {1'b0}} : cic_d8_q;
      wire [W-1:L9] cic_d9 = cic_flush_at[6] ? {(W - L9) {1'b0}} : cic_d9_q;
      /* verilator lint_off UNUSEDSIGNAL */
      wire [W-1:L8] cic_w8;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [W-1:L9] cic_in9 = cic_w8[W-1:L9];
      wire [W-1:L9] cic_w9;

      mcd_ddc_add #(
          .W(W - L8)
      ) u_comb8 (
          .add_a(cic_in8),
          .add_b(~cic_d8),
          .add_carry(1'b1),
          .add_sum(cic_w8)
      );

      mcd_ddc_add #(
          .W(W - L9)
      ) u_comb9 (
          .add_a(cic_in9),
          .add_b(~cic_d9),
          .add_carry(1'b1),
          .add_sum(cic_w9)
      );

      always @(posedge clk) begin
        if (cic_en8) begin
          cic_d8_q <= cic_in8;
          cic_d9_q <= cic_in9;
        end
        cic_w9_q <= cic_w9;
      end

      // comb 10 and output rounding
      reg  [  W-1:L10] cic_d10_q;
      wire             cic_en10 = cic_vld_at[7] & cic_dec_at[7];
      wire [  W-1:L10] cic_in10 = cic_w9_q[W-1:L10];
      wire [  W-1:L10] cic_d10 = cic_flush_at[7] ? {(W - L10) {1'b0}} : cic_d10_q;
      wire [W-1-L10:0] cic_half = {{(W - L10 - 1) {1'b0}}, 1'b1} << ROUND_BIT;
      wire [  W-1:L10] cic_diff10;

      mcd_ddc_add #(
          .W(W - L10)
      ) u_comb10 (
          .add_a(cic_in10),
          .add_b(~cic_d10),
          .add_carry(1'b1),
          .add_sum(cic_diff10)
      );

      /* verilator lint_off UNUSEDSIGNAL */
      wire [W-1:L10] cic_w10 = cic_diff10 + cic_half;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        if (cic_en10) begin
          cic_d10_q <= cic_in10;
        end
      end

      assign cic_out[p*MCD_SW+:MCD_SW] = cic_w10[MCD_DDC_CIC_OUT_LSB+:MCD_SW];
    end
  endgenerate

endmodule
