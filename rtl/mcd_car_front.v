module mcd_car_front (
    clk,
    rst_n,
    car_hdr_s0,
    car_loop_rdata_s1,
    car_loop_s0,
    car_mod_s1,
    car_ontime_s0,
    car_sync_set_s1,
    car_xsum_s0,
    eq_i,
    eq_q,
    car_cos_s5,
    car_sin_s5,
    car_freq_s5,
    car_hdr_s5,
    car_loop_s5,
    car_mod_s5,
    car_phase_next_s5,
    car_sym_s5,
    car_sync_set_s5,
    car_vld_s5,
    car_xi_s5,
    car_xq_s5,
    car_yi_s5,
    car_yq_s5
);

  `include "mcd_defs.vh"
  `include "mcd_car_defs.vh"

  input wire clk;
  input wire rst_n;

  // on-time item and loop context
  input wire [MCD_HDR_W-1:0] car_hdr_s0;
  input wire [CAR_LOOP_CTX_W-1:0] car_loop_rdata_s1;
  input wire [CAR_LOOP_ACT_W-1:0] car_loop_s0;
  input wire [MCD_MOD_W-1:0] car_mod_s1;
  input wire car_ontime_s0;
  input wire [CAR_SYNC_SET_W-1:0] car_sync_set_s1;
  input signed [MCD_SW:0] car_xsum_s0;
  input wire [MCD_SW-1:0] eq_i;
  input wire [MCD_SW-1:0] eq_q;

  // derotated symbol with its set and feedback terms
  output reg signed [CAR_COEF_W-1:0] car_cos_s5;
  output reg signed [CAR_COEF_W-1:0] car_sin_s5;
  output reg [CAR_FREQ_W-1:0] car_freq_s5;
  output reg [MCD_HDR_W-1:0] car_hdr_s5;
  output reg [CAR_LOOP_ACT_W-1:0] car_loop_s5;
  output reg [MCD_MOD_W-1:0] car_mod_s5;
  output reg [CAR_PHASE_W-1:0] car_phase_next_s5;
  output reg [CAR_SYM_W-1:0] car_sym_s5;
  output reg [CAR_SYNC_SET_W-1:0] car_sync_set_s5;
  output reg car_vld_s5;
  output reg signed [MCD_SW-1:0] car_xi_s5;
  output reg signed [MCD_SW-1:0] car_xq_s5;
  output wire [MCD_SW-1:0] car_yi_s5;
  output wire [MCD_SW-1:0] car_yq_s5;

  // stage 1
  reg car_vld_s1;
  reg [MCD_HDR_W-1:0] car_hdr_s1;
  reg [MCD_SW-1:0] car_xi_s1;
  reg [MCD_SW-1:0] car_xq_s1;
  reg signed [MCD_SW:0] car_xsum_s1;
  reg [CAR_LOOP_ACT_W-1:0] car_loop_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      car_vld_s1 <= 1'b0;
    end else begin
      car_vld_s1 <= car_ontime_s0;
    end
  end

  always @(posedge clk) begin
    car_hdr_s1  <= car_hdr_s0;
    car_xi_s1   <= eq_i;
    car_xq_s1   <= eq_q;
    car_xsum_s1 <= car_xsum_s0;
    car_loop_s1 <= car_loop_s0;
  end

  wire car_flush_s1 = car_hdr_s1[MCD_HDR_FLUSH];
  wire [CAR_PHASE_W-1:0] car_phase_s1 = car_flush_s1 ? {CAR_PHASE_W{1'b0}} :
      car_loop_rdata_s1[CAR_PHASE_W-1:0];
  wire [CAR_FREQ_W-1:0] car_freq_s1 = car_flush_s1 ? {CAR_FREQ_W{1'b0}} :
      car_loop_rdata_s1[CAR_PHASE_W+:CAR_FREQ_W];
  wire [CAR_SYM_W-1:0] car_sym_s1 = car_flush_s1 ? {CAR_SYM_W{1'b0}} :
      car_loop_rdata_s1[CAR_LOOP_SYM_LSB+:CAR_SYM_W];

  // sine lookup at i and 255 - i. The table holds the pair T[k], T[255 - k]
  // for k below 128, so the upper half of i reads k = 255 - i with the pair swapped.
  wire [CAR_TAB_ADDR_W-1:0] car_tab_addr_s1 = car_phase_s1[CAR_PHASE_W-3-:CAR_TAB_ADDR_W];
  wire car_tab_upper_s1 = car_tab_addr_s1[CAR_TAB_ADDR_W-1];
  wire [CAR_TAB_ADDR_W-2:0] car_tab_fold_s1 = car_tab_upper_s1 ?
      ~car_tab_addr_s1[CAR_TAB_ADDR_W-2:0] : car_tab_addr_s1[CAR_TAB_ADDR_W-2:0];
  wire [2*CAR_TAB_W-1:0] car_tab_pair_s1;

  mcd_car_sin_rom u_sin_rom (
      .addr(car_tab_fold_s1),
      .data(car_tab_pair_s1)
  );

  wire [CAR_TAB_W-1:0] car_tab_near_s1 = car_tab_pair_s1[2*CAR_TAB_W-1:CAR_TAB_W];
  wire [CAR_TAB_W-1:0] car_tab_far_s1 = car_tab_pair_s1[CAR_TAB_W-1:0];
  wire [CAR_TAB_W-1:0] car_tab_sin_s1 = car_tab_upper_s1 ? car_tab_far_s1 : car_tab_near_s1;
  wire [CAR_TAB_W-1:0] car_tab_cos_s1 = car_tab_upper_s1 ? car_tab_near_s1 : car_tab_far_s1;

  // stage 2
  reg car_vld_s2;
  reg [MCD_HDR_W-1:0] car_hdr_s2;
  reg [MCD_SW-1:0] car_xi_s2;
  reg [MCD_SW-1:0] car_xq_s2;
  reg signed [MCD_SW:0] car_xsum_s2;
  reg [MCD_MOD_W-1:0] car_mod_s2;
  reg [CAR_LOOP_ACT_W-1:0] car_loop_s2;
  reg [CAR_SYNC_SET_W-1:0] car_sync_set_s2;
  reg [CAR_TAB_W-1:0] car_tab_sin_s2;
  reg [CAR_TAB_W-1:0] car_tab_cos_s2;
  reg [1:0] car_quad_s2;
  reg [CAR_PHASE_W-1:0] car_phase_next_s2;
  reg [CAR_FREQ_W-1:0] car_freq_s2;
  reg [CAR_SYM_W-1:0] car_sym_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      car_vld_s2 <= 1'b0;
    end else begin
      car_vld_s2 <= car_vld_s1;
    end
  end

  always @(posedge clk) begin
    car_hdr_s2 <= car_hdr_s1;
    car_xi_s2 <= car_xi_s1;
    car_xq_s2 <= car_xq_s1;
    car_xsum_s2 <= car_xsum_s1;
    car_mod_s2 <= car_mod_s1;
    car_loop_s2 <= car_loop_s1;
    car_sync_set_s2 <= car_sync_set_s1;
    car_tab_sin_s2 <= car_tab_sin_s1;
    car_tab_cos_s2 <= car_tab_cos_s1;
    car_quad_s2 <= car_phase_s1[CAR_PHASE_W-1-:2];
    car_phase_next_s2 <= car_phase_s1 + car_freq_s1[CAR_FREQ_W-1:CAR_FREQ_FRAC];
    car_freq_s2 <= car_freq_s1;
    car_sym_s2 <= car_sym_s1;
  end

  // quadrant signs
  wire signed [CAR_COEF_W-1:0] car_sin_s2;
  wire signed [CAR_COEF_W-1:0] car_cos_s2;

  mcd_car_quad #(
      .TAB_W(CAR_TAB_W),
      .OUT_W(CAR_COEF_W)
  ) u_quad (
      .quad_sel (car_quad_s2),
      .quad_near(car_tab_sin_s2),
      .quad_far (car_tab_cos_s2),
      .quad_sin (car_sin_s2),
      .quad_cos (car_cos_s2)
  );

  // stage 3
  reg car_vld_s3;
  reg [MCD_HDR_W-1:0] car_hdr_s3;
  reg signed [MCD_SW-1:0] car_xi_s3;
  reg signed [MCD_SW-1:0] car_xq_s3;
  reg signed [MCD_SW:0] car_xsum_s3;
  reg [MCD_MOD_W-1:0] car_mod_s3;
  reg [CAR_LOOP_ACT_W-1:0] car_loop_s3;
  reg [CAR_SYNC_SET_W-1:0] car_sync_set_s3;
  reg [CAR_PHASE_W-1:0] car_phase_next_s3;
  reg [CAR_FREQ_W-1:0] car_freq_s3;
  reg [CAR_SYM_W-1:0] car_sym_s3;
  reg signed [CAR_COEF_W-1:0] car_cos_s3;
  reg signed [CAR_COEF_W-1:0] car_smc_s3;
  reg signed [CAR_COEF_W-1:0] car_cps_s3;
  reg signed [CAR_COEF_W-1:0] car_sin_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      car_vld_s3 <= 1'b0;
    end else begin
      car_vld_s3 <= car_vld_s2;
    end
  end

  always @(posedge clk) begin
    car_hdr_s3 <= car_hdr_s2;
    car_xi_s3 <= car_xi_s2;
    car_xq_s3 <= car_xq_s2;
    car_xsum_s3 <= car_xsum_s2;
    car_mod_s3 <= car_mod_s2;
    car_loop_s3 <= car_loop_s2;
    car_sync_set_s3 <= car_sync_set_s2;
    car_phase_next_s3 <= car_phase_next_s2;
    car_freq_s3 <= car_freq_s2;
    car_sym_s3 <= car_sym_s2;
    car_cos_s3 <= car_cos_s2;
    car_smc_s3 <= car_sin_s2 - car_cos_s2;
    car_cps_s3 <= car_cos_s2 + car_sin_s2;
    car_sin_s3 <= car_sin_s2;
  end

  // stages 4 and 5, derotator

  mcd_car_rot #(
      .IN_W  (MCD_SW),
      .COEF_W(CAR_COEF_W)
  ) u_derotator (
      .clk(clk),
      .rot_sum(car_xsum_s3),
      .rot_a(car_xi_s3),
      .rot_b(car_xq_s3),
      .rot_cos(car_cos_s3),
      .rot_smc(car_smc_s3),
      .rot_cps(car_cps_s3),
      .rot_i(car_yi_s5),
      .rot_q(car_yq_s5)
  );

  reg car_vld_s4;
  reg [MCD_HDR_W-1:0] car_hdr_s4;
  reg [MCD_MOD_W-1:0] car_mod_s4;
  reg [CAR_LOOP_ACT_W-1:0] car_loop_s4;
  reg [CAR_SYNC_SET_W-1:0] car_sync_set_s4;
  reg [CAR_PHASE_W-1:0] car_phase_next_s4;
  reg [CAR_FREQ_W-1:0] car_freq_s4;
  reg [CAR_SYM_W-1:0] car_sym_s4;
  reg signed [CAR_COEF_W-1:0] car_cos_s4;
  reg signed [CAR_COEF_W-1:0] car_sin_s4;
  reg signed [MCD_SW-1:0] car_xi_s4;
  reg signed [MCD_SW-1:0] car_xq_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      car_vld_s4 <= 1'b0;
    end else begin
      car_vld_s4 <= car_vld_s3;
    end
  end

  always @(posedge clk) begin
    car_hdr_s4 <= car_hdr_s3;
    car_mod_s4 <= car_mod_s3;
    car_loop_s4 <= car_loop_s3;
    car_sync_set_s4 <= car_sync_set_s3;
    car_phase_next_s4 <= car_phase_next_s3;
    car_freq_s4 <= car_freq_s3;
    car_sym_s4 <= car_sym_s3;
    car_cos_s4 <= car_cos_s3;
    car_sin_s4 <= car_sin_s3;
    car_xi_s4 <= car_xi_s3;
    car_xq_s4 <= car_xq_s3;
  end


  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      car_vld_s5 <= 1'b0;
    end else begin
      car_vld_s5 <= car_vld_s4;
    end
  end

  always @(posedge clk) begin
    car_hdr_s5 <= car_hdr_s4;
    car_mod_s5 <= car_mod_s4;
    car_loop_s5 <= car_loop_s4;
    car_sync_set_s5 <= car_sync_set_s4;
    car_phase_next_s5 <= car_phase_next_s4;
    car_freq_s5 <= car_freq_s4;
    car_sym_s5 <= car_sym_s4;
    car_cos_s5 <= car_cos_s4;
    car_sin_s5 <= car_sin_s4;
    car_xi_s5 <= car_xi_s4;
    car_xq_s5 <= car_xq_s4;
  end

endmodule
