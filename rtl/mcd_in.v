module mcd_in (
    clk,
    rst_n,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tdata,
    s_axis_tuser,
    ctl_ic_dc_i,
    ctl_ic_dc_q,
    ctl_ic_gain,
    ctl_ic_phase,
    ctl_ic_commit,
    in_vld,
    in_i,
    in_q,
    in_idx,
    in_ovr,
    in_ic_done
);

  `include "mcd_defs.vh"
  `include "mcd_ddc_defs.vh"

  input wire clk;
  input wire rst_n;

  input wire s_axis_tvalid;
  output wire s_axis_tready;
  input wire [2*MCD_IN_W-1:0] s_axis_tdata;
  input wire [MCD_IN_USER_W-1:0] s_axis_tuser;

  input wire [MCD_IN_COEF_W-1:0] ctl_ic_dc_i;
  input wire [MCD_IN_COEF_W-1:0] ctl_ic_dc_q;
  input wire [MCD_IN_COEF_W-1:0] ctl_ic_gain;
  input wire [MCD_IN_COEF_W-1:0] ctl_ic_phase;
  input wire ctl_ic_commit;

  output reg in_vld;
  output reg [MCD_IN_W-1:0] in_i;
  output reg [MCD_IN_W-1:0] in_q;
  output reg [MCD_IDX_W-1:0] in_idx;
  output reg in_ovr;
  output reg in_ic_done;

  localparam integer PROD_W = MCD_IN_DIFF_W + MCD_IN_COEF_W;
  localparam signed [MCD_IN_SUM_W-1:0] ROUND_HALF = 36'sd1 <<< (MCD_IN_SUM_SHIFT - 1);
  localparam signed [MCD_IN_SUM_W-1:0] OUT_MAX = 36'sd32767;
  localparam signed [MCD_IN_SUM_W-1:0] OUT_MIN = -36'sd32768;

  // ready has a flop of its own, so the synchronized reset drives only
  // asynchronous reset pins
  reg in_ready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_ready_q <= 1'b0;
    end else begin
      in_ready_q <= 1'b1;
    end
  end

  assign s_axis_tready = in_ready_q;

  wire in_accept = s_axis_tvalid & in_ready_q;

  // active coefficient set
  reg [MCD_IN_COEF_W-1:0] in_dc_i_q;
  reg [MCD_IN_COEF_W-1:0] in_dc_q_q;
  reg [MCD_IN_COEF_W-1:0] in_gain_q;
  reg [MCD_IN_COEF_W-1:0] in_phase_q;
  reg in_done_pend_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_dc_i_q  <= {MCD_IN_COEF_W{1'b0}};
      in_dc_q_q  <= {MCD_IN_COEF_W{1'b0}};
      in_gain_q  <= MCD_IN_GAIN_ONE;
      in_phase_q <= {MCD_IN_COEF_W{1'b0}};
    end else if (ctl_ic_commit) begin
      in_dc_i_q  <= ctl_ic_dc_i;
      in_dc_q_q  <= ctl_ic_dc_q;
      in_gain_q  <= ctl_ic_gain;
      in_phase_q <= ctl_ic_phase;
    end
  end

  // stage 1, input register with the dc offset removed. A sample accepted in
  // a commit cycle already takes the new offsets from the inputs.
  wire [MCD_IN_COEF_W-1:0] in_dc_i_now = ctl_ic_commit ? ctl_ic_dc_i : in_dc_i_q;
  wire [MCD_IN_COEF_W-1:0] in_dc_q_now = ctl_ic_commit ? ctl_ic_dc_q : in_dc_q_q;

  reg in_vld_s1;
  reg in_ovr_s1;
  reg in_done_s1;
  reg signed [MCD_IN_DIFF_W-1:0] in_di_s1;
  reg signed [MCD_IN_DIFF_W-1:0] in_dq_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_vld_s1  <= 1'b0;
      in_ovr_s1  <= 1'b0;
      in_done_s1 <= 1'b0;
    end else begin
      in_vld_s1  <= in_accept;
      in_ovr_s1  <= in_accept & s_axis_tuser[0];
      in_done_s1 <= in_accept & (in_done_pend_q | ctl_ic_commit);
    end
  end

  always @(posedge clk) begin
    in_di_s1 <= $signed(s_axis_tdata[15:0]) - $signed(in_dc_i_now);
    in_dq_s1 <= $signed(s_axis_tdata[31:16]) - $signed(in_dc_q_now);
  end

  // commit waiting for its first sample
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_done_pend_q <= 1'b0;
    end else begin
      in_done_pend_q <= (in_done_pend_q | ctl_ic_commit) & ~in_accept;
    end
  end

  // stage 2, products
  reg in_vld_s2;
  reg in_ovr_s2;
  reg in_done_s2;
  reg [MCD_IN_W-1:0] in_i_s2;
  reg signed [PROD_W-1:0] in_qg_s2;
  reg signed [PROD_W-1:0] in_ip_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_vld_s2  <= 1'b0;
      in_ovr_s2  <= 1'b0;
      in_done_s2 <= 1'b0;
    end else begin
      in_vld_s2  <= in_vld_s1;
      in_ovr_s2  <= in_ovr_s1;
      in_done_s2 <= in_done_s1;
    end
  end

  wire [PROD_W-1:0] in_qg_s1;
  wire [PROD_W-1:0] in_ip_s1;

  mcd_mul_booth #(
      .A_W  (MCD_IN_DIFF_W),
      .B_W  (MCD_IN_COEF_W),
      .OUT_W(PROD_W)
  ) u_mul_qg (
      .a   (in_dq_s1),
      .b   (in_gain_q),
      .prod(in_qg_s1)
  );

  mcd_mul_booth #(
      .A_W  (MCD_IN_DIFF_W),
      .B_W  (MCD_IN_COEF_W),
      .OUT_W(PROD_W)
  ) u_mul_ip (
      .a   (in_di_s1),
      .b   (in_phase_q),
      .prod(in_ip_s1)
  );

  always @(posedge clk) begin
    in_qg_s2 <= in_qg_s1;
    in_ip_s2 <= in_ip_s1;
    if (in_di_s1 > $signed(OUT_MAX[MCD_IN_DIFF_W-1:0])) begin
      in_i_s2 <= OUT_MAX[MCD_IN_W-1:0];
    end else if (in_di_s1 < $signed(OUT_MIN[MCD_IN_DIFF_W-1:0])) begin
      in_i_s2 <= OUT_MIN[MCD_IN_W-1:0];
    end else begin
      in_i_s2 <= in_di_s1[MCD_IN_W-1:0];
    end
  end

  // stage 3, sum, rounding and saturation
  localparam integer EXT_W = MCD_IN_SUM_W - PROD_W;
  wire signed [MCD_IN_SUM_W-1:0] in_qg_x_s2 = {{EXT_W{in_qg_s2[PROD_W-1]}}, in_qg_s2};
  wire signed [MCD_IN_SUM_W-1:0] in_ip_x_s2 = {{EXT_W{in_ip_s2[PROD_W-1]}}, in_ip_s2};
  wire signed [MCD_IN_SUM_W-1:0] in_sum_s2 = (in_qg_x_s2 <<< 1) + in_ip_x_s2 + ROUND_HALF;
  wire signed [MCD_IN_SUM_W-1:0] in_scaled_s2 = in_sum_s2 >>> MCD_IN_SUM_SHIFT;

  // the index port doubles as the sample counter. It resets to all ones, and
  // the first sample after reset leaves with index 0.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_vld <= 1'b0;
      in_ovr <= 1'b0;
      in_ic_done <= 1'b0;
      in_idx <= {MCD_IDX_W{1'b1}};
    end else begin
      in_vld <= in_vld_s2;
      in_ovr <= in_ovr_s2;
      in_ic_done <= in_done_s2;
      if (in_vld_s2) begin
        in_idx <= in_idx + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    in_i <= in_i_s2;
    if (in_scaled_s2 > OUT_MAX) begin
      in_q <= OUT_MAX[MCD_IN_W-1:0];
    end else if (in_scaled_s2 < OUT_MIN) begin
      in_q <= OUT_MIN[MCD_IN_W-1:0];
    end else begin
      in_q <= in_scaled_s2[MCD_IN_W-1:0];
    end
  end

endmodule
