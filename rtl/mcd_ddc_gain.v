module mcd_ddc_gain #(
    parameter integer NUM_CHANNELS = 8
) (
    clk,
    rst_n,
    sched_vld,
    sched_hdr,
    sched_i,
    sched_q,
    ctl_cic_r,
    gain_vld,
    gain_hdr,
    gain_i,
    gain_q
);

  `include "mcd_defs.vh"
  `include "mcd_ddc_defs.vh"

  input wire clk;
  input wire rst_n;

  input wire sched_vld;
  input wire [MCD_HDR_W-1:0] sched_hdr;
  input wire [MCD_SW-1:0] sched_i;
  input wire [MCD_SW-1:0] sched_q;

  input wire [NUM_CHANNELS*MCD_CIC_R_W-1:0] ctl_cic_r;

  output reg gain_vld;
  output reg [MCD_HDR_W-1:0] gain_hdr;
  output reg [MCD_SW-1:0] gain_i;
  output reg [MCD_SW-1:0] gain_q;

  localparam integer N = NUM_CHANNELS;
  localparam integer PROD_W = MCD_SW + MCD_DDC_GAIN_W + 1;
  localparam signed [PROD_W-1:0] ROUND_HALF = 37'sd1 <<< (MCD_DDC_GAIN_FRAC - 1);
  localparam signed [PROD_W-1:0] OUT_MAX = 37'sd131071;
  localparam signed [PROD_W-1:0] OUT_MIN = -37'sd131072;

  wire [MCD_CH_W-1:0] gain_ch = sched_hdr[MCD_HDR_CH_LSB+:MCD_CH_W];
  wire gain_tok = sched_vld & sched_hdr[MCD_HDR_TOK];

  // active ratio per channel
  reg [N*MCD_CIC_R_W-1:0] gain_r_q;
  wire [MCD_CIC_R_W-1:0] gain_r_sel = sched_hdr[MCD_HDR_TOK] ?
      ctl_cic_r[gain_ch*MCD_CIC_R_W+:MCD_CIC_R_W] : gain_r_q[gain_ch*MCD_CIC_R_W+:MCD_CIC_R_W];

  integer n;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (n = 0; n < N; n = n + 1) begin
        gain_r_q[n*MCD_CIC_R_W+:MCD_CIC_R_W] <= MCD_DDC_R_RESET;
      end
    end else if (gain_tok) begin
      gain_r_q[gain_ch*MCD_CIC_R_W+:MCD_CIC_R_W] <= ctl_cic_r[gain_ch*MCD_CIC_R_W+:MCD_CIC_R_W];
    end
  end

  // stage 1, ratio select
  reg gain_vld_s1;
  reg [MCD_HDR_W-1:0] gain_hdr_s1;
  reg [MCD_SW-1:0] gain_i_s1;
  reg [MCD_SW-1:0] gain_q_s1;
  reg [MCD_CIC_R_W-1:0] gain_r_s1;

  // stage 2, residual gain table
  wire [MCD_DDC_GAIN_W-1:0] gain_k_s1;

  mcd_ddc_gain_rom u_rom (
      .cic_r(gain_r_s1),
      .data (gain_k_s1)
  );

  reg gain_vld_s2;
  reg [MCD_HDR_W-1:0] gain_hdr_s2;
  reg signed [MCD_SW-1:0] gain_i_s2;
  reg signed [MCD_SW-1:0] gain_q_s2;
  reg signed [MCD_DDC_GAIN_W:0] gain_k_s2;

  // stage 3, products
  reg gain_vld_s3;
  reg [MCD_HDR_W-1:0] gain_hdr_s3;
  reg signed [PROD_W-1:0] gain_pi_s3;
  reg signed [PROD_W-1:0] gain_pq_s3;

  wire [PROD_W-1:0] gain_pi_s2;
  wire [PROD_W-1:0] gain_pq_s2;

  mcd_mul_booth #(
      .A_W  (MCD_DDC_GAIN_W + 1),
      .B_W  (MCD_SW),
      .OUT_W(PROD_W)
  ) u_mul_i (
      .a   (gain_k_s2),
      .b   (gain_i_s2),
      .prod(gain_pi_s2)
  );

  mcd_mul_booth #(
      .A_W  (MCD_DDC_GAIN_W + 1),
      .B_W  (MCD_SW),
      .OUT_W(PROD_W)
  ) u_mul_q (
      .a   (gain_k_s2),
      .b   (gain_q_s2),
      .prod(gain_pq_s2)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_vld_s1 <= 1'b0;
      gain_vld_s2 <= 1'b0;
      gain_vld_s3 <= 1'b0;
      gain_vld <= 1'b0;
    end else begin
      gain_vld_s1 <= sched_vld;
      gain_vld_s2 <= gain_vld_s1;
      gain_vld_s3 <= gain_vld_s2;
      gain_vld <= gain_vld_s3;
    end
  end

  always @(posedge clk) begin
    gain_hdr_s1 <= sched_hdr;
    gain_i_s1   <= sched_i;
    gain_q_s1   <= sched_q;
    gain_r_s1   <= gain_r_sel;

    gain_hdr_s2 <= gain_hdr_s1;
    gain_i_s2   <= gain_i_s1;
    gain_q_s2   <= gain_q_s1;
    gain_k_s2   <= {1'b0, gain_k_s1};

    gain_hdr_s3 <= gain_hdr_s2;
    gain_pi_s3  <= gain_pi_s2;
    gain_pq_s3  <= gain_pq_s2;
  end

  // stage 4, rounding and saturation
  wire signed [PROD_W-1:0] gain_ri_s3 = (gain_pi_s3 + ROUND_HALF) >>> MCD_DDC_GAIN_FRAC;
  wire signed [PROD_W-1:0] gain_rq_s3 = (gain_pq_s3 + ROUND_HALF) >>> MCD_DDC_GAIN_FRAC;

  always @(posedge clk) begin
    gain_hdr <= gain_hdr_s3;
    if (gain_ri_s3 > OUT_MAX) begin
      gain_i <= OUT_MAX[MCD_SW-1:0];
    end else if (gain_ri_s3 < OUT_MIN) begin
      gain_i <= OUT_MIN[MCD_SW-1:0];
    end else begin
      gain_i <= gain_ri_s3[MCD_SW-1:0];
    end
    if (gain_rq_s3 > OUT_MAX) begin
      gain_q <= OUT_MAX[MCD_SW-1:0];
    end else if (gain_rq_s3 < OUT_MIN) begin
      gain_q <= OUT_MIN[MCD_SW-1:0];
    end else begin
      gain_q <= gain_rq_s3[MCD_SW-1:0];
    end
  end

endmodule
