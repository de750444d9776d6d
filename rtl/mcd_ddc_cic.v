module mcd_ddc_cic (
    input wire clk,
    input wire rst_n,

    input wire        cic_vld,
    input wire        cic_flush,
    input wire        cic_dec,
    input wire [ 4:0] cic_shift,
    input wire [17:0] cic_in_i,
    input wire [17:0] cic_in_q,

    output reg        cic_out_vld,
    output reg [17:0] cic_out_i,
    output reg [17:0] cic_out_q
);

  `include "mcd_defs.vh"
  `include "mcd_ddc_defs.vh"

  localparam integer STAGES = 10;
  localparam integer INTEGRATORS = 5;
  localparam integer W = MCD_DDC_CIC_W;

  // lsb position kept by each stage, stage 0 being the pre-shift register
  function integer prune;
    input integer stage;
    begin
      case (stage)
        0: prune = MCD_DDC_PRUNE_1;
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

  localparam integer PARTS = 2;
  localparam integer LSB0 = prune(0);
  localparam integer LSB10 = prune(STAGES);
  localparam integer OUT_W = W - LSB10;
  localparam integer ROUND_BIT = MCD_DDC_CIC_OUT_LSB - 1 - LSB10;

  reg [  STAGES:0] cic_vld_q;
  reg [STAGES-1:0] cic_flush_q;
  reg [  STAGES:0] cic_dec_q;

  // stage controls, the combs see decimation samples only
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cic_vld_q <= {(STAGES + 1) {1'b0}};
    end else begin
      cic_vld_q <= {
        cic_vld_q[STAGES-1:INTEGRATORS] & cic_dec_q[STAGES-1:INTEGRATORS],
        cic_vld_q[INTEGRATORS-1:0],
        cic_vld
      };
    end
  end

  always @(posedge clk) begin
    cic_flush_q <= {cic_flush_q[STAGES-2:0], cic_flush};
    cic_dec_q   <= {cic_dec_q[STAGES-1:0], cic_dec};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cic_out_vld <= 1'b0;
    end else begin
      cic_out_vld <= cic_vld_q[STAGES] & cic_dec_q[STAGES];
    end
  end

  wire [PARTS*MCD_SW-1:0] cic_in = {cic_in_q, cic_in_i};
  wire [PARTS*MCD_SW-1:0] cic_out;

  always @(posedge clk) begin
    cic_out_i <= cic_out[0+:MCD_SW];
    cic_out_q <= cic_out[MCD_SW+:MCD_SW];
  end

  genvar j;
  genvar p;
  generate
    for (p = 0; p < PARTS; p = p + 1) begin : g_part
      // stage outputs as 48-bit values with the pruned bits zero, which
      // leaves the pruned and rounded-off bits unread
      /* verilator lint_off UNUSEDSIGNAL */
      wire [(STAGES+1)*W-1:0] cic_value;

      // pre-shift
      wire [MCD_SW-1:0] cic_part = cic_in[p*MCD_SW+:MCD_SW];
      wire signed [W-1:0] cic_wide = {{(W - MCD_SW) {cic_part[MCD_SW-1]}}, cic_part};
      wire [W-1:0] cic_shifted = cic_wide <<< cic_shift;
      /* verilator lint_on UNUSEDSIGNAL */
      reg [W-1:LSB0] cic_pre_q;

      always @(posedge clk) begin
        cic_pre_q <= cic_shifted[W-1:LSB0];
      end

      assign cic_value[0+:W] = {cic_pre_q, {LSB0{1'b0}}};

      for (j = 1; j <= STAGES; j = j + 1) begin : g_stage
        localparam integer LSB = prune(j);
        wire [W-1:LSB] cic_stage_in = cic_value[(j-1)*W+LSB+:W-LSB];
        wire cic_stage_en = cic_vld_q[j-1] & ((j <= INTEGRATORS) | cic_dec_q[j-1]);
        reg [W-1:LSB] cic_stage_q;

        if (j <= INTEGRATORS) begin : g_int
          // a flushing sample starts the sum from zero
          wire [W-1:LSB] cic_acc_prev = cic_flush_q[j-1] ? {(W - LSB) {1'b0}} : cic_stage_q;

          always @(posedge clk) begin
            if (cic_stage_en) begin
              cic_stage_q <= cic_acc_prev + cic_stage_in;
            end
          end
        end else begin : g_comb
          reg  [W-1:LSB] cic_delay_q;
          wire [W-1:LSB] cic_delay_prev = cic_flush_q[j-1] ? {(W - LSB) {1'b0}} : cic_delay_q;

          always @(posedge clk) begin
            if (cic_stage_en) begin
              cic_stage_q <= cic_stage_in - cic_delay_prev;
              cic_delay_q <= cic_stage_in;
            end
          end
        end

        assign cic_value[j*W+:W] = {cic_stage_q, {LSB{1'b0}}};
      end

      // output rounding
      wire [OUT_W-1:0] cic_last = cic_value[STAGES*W+LSB10+:OUT_W];
      /* verilator lint_off UNUSEDSIGNAL */
      wire [OUT_W-1:0] cic_rounded = cic_last + ({{(OUT_W - 1) {1'b0}}, 1'b1} << ROUND_BIT);
      /* verilator lint_on UNUSEDSIGNAL */

      assign cic_out[p*MCD_SW+:MCD_SW] = cic_rounded[MCD_DDC_CIC_OUT_LSB-LSB10+:MCD_SW];
    end
  endgenerate

endmodule
