module mcd_eq_cma #(
    parameter integer SLOT_AW = 5,
    parameter integer YW = 12,
    parameter integer CODE_W = 8
) (
    clk,
    rst_n,
    cma_vld_s13,
    cma_slot_s13,
    cma_y_i_s13,
    cma_y_q_s13,
    cma_we_s17,
    cma_waddr_s17,
    cma_wdata_s17
);

  `include "mcd_defs.vh"
  `include "mcd_eq_defs.vh"

  input wire clk;
  input wire rst_n;

  input wire cma_vld_s13;
  input wire [SLOT_AW-1:0] cma_slot_s13;
  input wire [YW-1:0] cma_y_i_s13;
  input wire [YW-1:0] cma_y_q_s13;

  output reg cma_we_s17;
  output reg [SLOT_AW-1:0] cma_waddr_s17;
  output reg [CODE_W-1:0] cma_wdata_s17;

  localparam integer CW = YW;
  localparam integer SQ_W = 2 * CW;
  localparam integer PWR_W = SQ_W + 1;
  localparam integer EW = MCD_EQ_CMA_C_W;
  localparam integer MOD_PROD_W = CW + EW;
  localparam integer PWR_SHIFT = 2 * (MCD_EQ_REF_LOG2 - MCD_EQ_CMA_Y_SHIFT) - MCD_EQ_CMA_ONE_LOG2;
  localparam integer ERR_SHIFT = MCD_EQ_CMA_ONE_LOG2 - MCD_EQ_CMA_Y_SHIFT;
  localparam signed [PWR_W-1:0] MODULUS = 1 <<< MCD_EQ_CMA_ONE_LOG2;
  localparam signed [MOD_PROD_W-1:0] ROUND_HALF = 1 <<< (ERR_SHIFT - 1);

  // control pipe
  reg [2:0] cma_vld_pipe;
  reg [3*SLOT_AW-1:0] cma_slot_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cma_vld_pipe <= 3'b000;
      cma_we_s17   <= 1'b0;
    end else begin
      cma_vld_pipe <= {cma_vld_pipe[1:0], cma_vld_s13};
      cma_we_s17   <= cma_vld_pipe[2];
    end
  end

  always @(posedge clk) begin
    cma_slot_pipe <= {cma_slot_pipe[2*SLOT_AW-1:0], cma_slot_s13};
    cma_waddr_s17 <= cma_slot_pipe[2*SLOT_AW+:SLOT_AW];
  end

  // stage 13: squares, part 0 is i and part 1 is q
  wire [2*CW-1:0] cma_y_s13 = {cma_y_q_s13, cma_y_i_s13};
  wire [2*SQ_W-1:0] cma_sq_s13;
  reg signed [SQ_W-1:0] cma_sq_i_s14;
  reg signed [SQ_W-1:0] cma_sq_q_s14;
  reg [CW-1:0] cma_y_i_s14;
  reg [CW-1:0] cma_y_q_s14;

  genvar part;
  generate
    for (part = 0; part < 2; part = part + 1) begin : g_sq
      mcd_mul_booth #(
          .A_W  (CW),
          .B_W  (CW),
          .OUT_W(SQ_W)
      ) u_mul (
          .a   (cma_y_s13[part*CW+:CW]),
          .b   (cma_y_s13[part*CW+:CW]),
          .prod(cma_sq_s13[part*SQ_W+:SQ_W])
      );
    end
  endgenerate

  always @(posedge clk) begin
    cma_sq_i_s14 <= cma_sq_s13[0+:SQ_W];
    cma_sq_q_s14 <= cma_sq_s13[SQ_W+:SQ_W];
    cma_y_i_s14  <= cma_y_i_s13;
    cma_y_q_s14  <= cma_y_q_s13;
  end

  // stage 14: modulus error
  wire signed [PWR_W-1:0] cma_pwr_s14 = cma_sq_i_s14 + cma_sq_q_s14;
  wire signed [PWR_W-1:0] cma_dev_s14 = MODULUS - (cma_pwr_s14 >>> PWR_SHIFT);
  wire [EW-1:0] cma_dev_sat_s14;

  mcd_eq_sat #(
      .IW(PWR_W),
      .OW(EW)
  ) u_sat_dev (
      .sat_in (cma_dev_s14),
      .sat_out(cma_dev_sat_s14)
  );

  reg [EW-1:0] cma_dev_s15;
  reg [CW-1:0] cma_y_i_s15;
  reg [CW-1:0] cma_y_q_s15;

  always @(posedge clk) begin
    cma_dev_s15 <= cma_dev_sat_s14;
    cma_y_i_s15 <= cma_y_i_s14;
    cma_y_q_s15 <= cma_y_q_s14;
  end

  // stage 15: y times the modulus error
  wire [2*CW-1:0] cma_y_s15 = {cma_y_q_s15, cma_y_i_s15};
  wire [2*MOD_PROD_W-1:0] cma_prod_s15;
  reg signed [MOD_PROD_W-1:0] cma_prod_i_s16;
  reg signed [MOD_PROD_W-1:0] cma_prod_q_s16;

  generate
    for (part = 0; part < 2; part = part + 1) begin : g_err
      mcd_mul_booth #(
          .A_W  (EW),
          .B_W  (CW),
          .OUT_W(MOD_PROD_W)
      ) u_mul (
          .a   (cma_dev_s15),
          .b   (cma_y_s15[part*CW+:CW]),
          .prod(cma_prod_s15[part*MOD_PROD_W+:MOD_PROD_W])
      );
    end
  endgenerate

  always @(posedge clk) begin
    cma_prod_i_s16 <= cma_prod_s15[0+:MOD_PROD_W];
    cma_prod_q_s16 <= cma_prod_s15[MOD_PROD_W+:MOD_PROD_W];
  end

  // stage 16: scale and quantize, the quantizer clamps, so the error is not
  // saturated first
  localparam integer ERR_FULL_W = MOD_PROD_W - ERR_SHIFT + 1;
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [MOD_PROD_W-1:0] cma_err_i_s16 = (cma_prod_i_s16 + ROUND_HALF) >>> ERR_SHIFT;
  wire signed [MOD_PROD_W-1:0] cma_err_q_s16 = (cma_prod_q_s16 + ROUND_HALF) >>> ERR_SHIFT;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [MCD_EQ_QW-1:0] cma_code_i_s16;
  wire [MCD_EQ_QW-1:0] cma_code_q_s16;

  mcd_eq_quant #(
      .IW(ERR_FULL_W)
  ) u_quant_i (
      .quant_in  (cma_err_i_s16[ERR_FULL_W-1:0]),
      .quant_code(cma_code_i_s16)
  );

  mcd_eq_quant #(
      .IW(ERR_FULL_W)
  ) u_quant_q (
      .quant_in  (cma_err_q_s16[ERR_FULL_W-1:0]),
      .quant_code(cma_code_q_s16)
  );

  always @(posedge clk) begin
    cma_wdata_s17 <= {cma_code_q_s16, cma_code_i_s16};
  end

endmodule
