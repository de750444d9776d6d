module mcd_mf_crot #(
    parameter integer NUM_CHANNELS = 8
) (
    clk,
    rst_n,
    in_vld,
    in_hdr,
    in_i,
    in_q,
    ctl_mf_fstep,
    ctl_mf_gdelay,
    car_est_vld,
    car_est_ch,
    car_est_rcnt,
    car_est_sym,
    car_est_freq,
    car_est_acq,
    out_vld_s5,
    out_hdr_s5,
    out_acq_s5,
    out_i_s6,
    out_q_s6
);

  `include "mcd_defs.vh"
  `include "mcd_mf_defs.vh"

  input wire clk;
  input wire rst_n;

  input wire in_vld;
  input wire [MCD_HDR_W-1:0] in_hdr;
  input wire [MCD_SW-1:0] in_i;
  input wire [MCD_SW-1:0] in_q;

  input wire [NUM_CHANNELS*MCD_CFREQ_W-1:0] ctl_mf_fstep;
  input wire [NUM_CHANNELS*MCD_GDELAY_W-1:0] ctl_mf_gdelay;

  input wire car_est_vld;
  // channel bits above the build's channel count are not used
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [MCD_CH_W-1:0] car_est_ch;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [MCD_RCNT_W-1:0] car_est_rcnt;
  input wire [MCD_FB_SYM_W-1:0] car_est_sym;
  input wire [MCD_CFREQ_W-1:0] car_est_freq;
  input wire car_est_acq;

  output reg out_vld_s5;
  output reg [MCD_HDR_W-1:0] out_hdr_s5;
  output reg out_acq_s5;
  output reg [MCD_SW-1:0] out_i_s6;
  output reg [MCD_SW-1:0] out_q_s6;

  localparam integer N = NUM_CHANNELS;
  localparam integer AW = (N > 1) ? $clog2(N) : 1;
  localparam integer SW = MCD_SW;
  localparam integer FW = MF_PHASE_W;
  localparam integer SYM_W = MCD_FB_SYM_W;
  localparam integer RW = MCD_RCNT_W;
  localparam integer GW = MCD_GDELAY_W;
  localparam integer CTX_W = 3 * FW;
  localparam integer TW = MF_SIN_W + 1;
  localparam integer KW = TW + SW + 1;
  localparam integer YW = KW + 1;
  localparam integer QW = YW - MF_ROT_FRAC;
  localparam [SYM_W-1:0] EST_DELAY = MCD_EST_DELAY[SYM_W-1:0];

  // input and estimate registers
  reg crot_vld_s0;
  reg [MCD_HDR_W-1:0] crot_hdr_s0;
  reg [2*SW-1:0] crot_sample_s0;
  reg crot_est_vld_e0;
  reg [AW-1:0] crot_est_ch_e0;
  reg [SYM_W-1:0] crot_est_sym_e0;
  reg [RW-1:0] crot_est_rcnt_e0;
  reg crot_est_acq_e0;
  reg [FW-1:0] crot_est_freq_e0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crot_vld_s0 <= 1'b0;
      crot_hdr_s0 <= {MCD_HDR_W{1'b0}};
      crot_est_vld_e0 <= 1'b0;
      crot_est_ch_e0 <= {AW{1'b0}};
      crot_est_sym_e0 <= {SYM_W{1'b0}};
      crot_est_rcnt_e0 <= {RW{1'b0}};
      crot_est_acq_e0 <= 1'b0;
    end else begin
      crot_vld_s0 <= in_vld;
      crot_hdr_s0 <= in_hdr;
      crot_est_vld_e0 <= car_est_vld;
      crot_est_ch_e0 <= car_est_ch[AW-1:0];
      crot_est_sym_e0 <= car_est_sym + EST_DELAY;
      crot_est_rcnt_e0 <= car_est_rcnt;
      crot_est_acq_e0 <= car_est_acq;
    end
  end

  always @(posedge clk) begin
    crot_sample_s0   <= {in_q, in_i};
    crot_est_freq_e0 <= car_est_freq;
  end

  // per-channel control state
  reg [N*SYM_W-1:0] crot_sym_q;
  reg [N*RW-1:0] crot_rcnt_q;
  reg [N-1:0] crot_armed_q;
  reg [N*GW-1:0] crot_count_q;
  reg [N-1:0] crot_pend_q;
  reg [N*SYM_W-1:0] crot_pend_sym_q;
  reg [N*RW-1:0] crot_pend_rcnt_q;
  reg [N-1:0] crot_pend_acq_q;
  reg [N-1:0] crot_acq_q;

  wire [AW-1:0] crot_ch_s0 = crot_hdr_s0[MCD_HDR_CH_LSB+:AW];
  wire crot_tok_s0 = crot_hdr_s0[MCD_HDR_TOK];
  wire crot_flush_s0 = crot_hdr_s0[MCD_HDR_FLUSH];
  wire crot_ontime_s0 = crot_hdr_s0[MCD_HDR_ONTIME];

  // the estimate of this cycle is taken ahead of the item of this cycle
  wire crot_est_here_s0 = crot_est_vld_e0 && (crot_est_ch_e0 == crot_ch_s0);
  wire crot_pend_s0 = crot_est_here_s0 || crot_pend_q[crot_ch_s0];
  wire [SYM_W-1:0] crot_pend_sym_s0 =
      crot_est_here_s0 ? crot_est_sym_e0 : crot_pend_sym_q[crot_ch_s0*SYM_W+:SYM_W];
  wire [RW-1:0] crot_pend_rcnt_s0 =
      crot_est_here_s0 ? crot_est_rcnt_e0 : crot_pend_rcnt_q[crot_ch_s0*RW+:RW];
  wire crot_pend_acq_s0 = crot_est_here_s0 ? crot_est_acq_e0 : crot_pend_acq_q[crot_ch_s0];

  // flush of the item
  wire [SYM_W-1:0] crot_sym_s0 =
      crot_flush_s0 ? {SYM_W{1'b0}} : crot_sym_q[crot_ch_s0*SYM_W+:SYM_W];
  wire [RW-1:0] crot_rcnt_s0 = crot_rcnt_q[crot_ch_s0*RW+:RW] + {{(RW - 1) {1'b0}}, crot_flush_s0};

  // hitless step
  wire crot_arm_s0 = crot_tok_s0 && !crot_flush_s0;
  wire crot_armed_s0 = crot_arm_s0 || (crot_armed_q[crot_ch_s0] && !crot_flush_s0);
  wire [GW-1:0] crot_count_s0 =
      crot_arm_s0 ? ctl_mf_gdelay[crot_ch_s0*GW+:GW] : crot_count_q[crot_ch_s0*GW+:GW];
  wire crot_step_s0 = crot_armed_s0 && (crot_count_s0 == {GW{1'b0}});

  // estimate load
  wire crot_hit_s0 = crot_ontime_s0 && !crot_flush_s0 && crot_pend_s0 &&
      (crot_pend_sym_s0 == crot_sym_s0);
  wire crot_load_s0 = crot_hit_s0 && (crot_pend_rcnt_s0 == crot_rcnt_s0);
  /* verilator lint_off UNUSEDSIGNAL */
  wire crot_drop_s0 = crot_hit_s0 && !crot_load_s0;
  /* verilator lint_on UNUSEDSIGNAL */

  // acquisition, from a flush to the item that loads an estimate kept by the range rule
  wire crot_acq_s0 = (crot_flush_s0 || crot_acq_q[crot_ch_s0]) &&
      !(crot_load_s0 && !crot_pend_acq_s0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crot_sym_q <= {(N * SYM_W) {1'b0}};
      crot_rcnt_q <= {(N * RW) {1'b0}};
      crot_armed_q <= {N{1'b0}};
      crot_count_q <= {(N * GW) {1'b0}};
      crot_pend_q <= {N{1'b0}};
      crot_pend_sym_q <= {(N * SYM_W) {1'b0}};
      crot_pend_rcnt_q <= {(N * RW) {1'b0}};
      crot_pend_acq_q <= {N{1'b0}};
      crot_acq_q <= {N{1'b0}};
    end else begin
      if (crot_est_vld_e0) begin
        crot_pend_q[crot_est_ch_e0] <= 1'b1;
        crot_pend_sym_q[crot_est_ch_e0*SYM_W+:SYM_W] <= crot_est_sym_e0;
        crot_pend_rcnt_q[crot_est_ch_e0*RW+:RW] <= crot_est_rcnt_e0;
        crot_pend_acq_q[crot_est_ch_e0] <= crot_est_acq_e0;
      end
      if (crot_vld_s0) begin
        crot_sym_q[crot_ch_s0*SYM_W+:SYM_W] <= crot_sym_s0 + {{(SYM_W - 1) {1'b0}}, crot_ontime_s0};
        crot_rcnt_q[crot_ch_s0*RW+:RW] <= crot_rcnt_s0;
        crot_armed_q[crot_ch_s0] <= crot_armed_s0 && !crot_step_s0;
        if (crot_armed_s0) begin
          crot_count_q[crot_ch_s0*GW+:GW] <= crot_count_s0 - {{(GW - 1) {1'b0}}, 1'b1};
        end
        crot_pend_q[crot_ch_s0] <= crot_pend_s0 && !crot_flush_s0 && !crot_hit_s0;
        crot_pend_sym_q[crot_ch_s0*SYM_W+:SYM_W] <= crot_pend_sym_s0;
        crot_pend_rcnt_q[crot_ch_s0*RW+:RW] <= crot_pend_rcnt_s0;
        crot_pend_acq_q[crot_ch_s0] <= crot_pend_acq_s0;
        crot_acq_q[crot_ch_s0] <= crot_acq_s0;
      end
    end
  end

  // estimate values, bypassed when written in the cycle of the read
  wire [FW-1:0] crot_est_rdata_s1;

  mcd_ram_1r1w #(
      .DW(FW),
      .DEPTH(N)
  ) u_est (
      .clk(clk),
      .we(crot_est_vld_e0),
      .waddr(crot_est_ch_e0),
      .wdata(crot_est_freq_e0),
      .re(crot_vld_s0 && crot_load_s0 && !crot_est_here_s0),
      .raddr(crot_ch_s0),
      .rdata(crot_est_rdata_s1)
  );

  // phase, word and step context
  reg crot_vld_s1;
  reg [MCD_HDR_W-1:0] crot_hdr_s1;
  reg crot_acq_s1;
  reg [2*SW-1:0] crot_sample_s1;
  reg crot_arm_s1;
  reg crot_step_s1;
  reg crot_load_s1;
  reg crot_bypass_s1;
  reg [FW-1:0] crot_fstep_s1;
  reg [FW-1:0] crot_est_freq_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crot_vld_s1 <= 1'b0;
      crot_hdr_s1 <= {MCD_HDR_W{1'b0}};
      crot_acq_s1 <= 1'b0;
      crot_arm_s1 <= 1'b0;
      crot_step_s1 <= 1'b0;
      crot_load_s1 <= 1'b0;
      crot_bypass_s1 <= 1'b0;
    end else begin
      crot_vld_s1 <= crot_vld_s0;
      crot_hdr_s1 <= crot_hdr_s0;
      crot_acq_s1 <= crot_acq_s0;
      crot_arm_s1 <= crot_vld_s0 && crot_arm_s0;
      crot_step_s1 <= crot_vld_s0 && crot_step_s0;
      crot_load_s1 <= crot_vld_s0 && crot_load_s0;
      crot_bypass_s1 <= crot_est_here_s0;
    end
  end

  always @(posedge clk) begin
    crot_sample_s1 <= crot_sample_s0;
    crot_fstep_s1 <= ctl_mf_fstep[crot_ch_s0*FW+:FW];
    crot_est_freq_s1 <= crot_est_freq_e0;
  end

  wire [AW-1:0] crot_ch_s1 = crot_hdr_s1[MCD_HDR_CH_LSB+:AW];
  wire crot_flush_s1 = crot_hdr_s1[MCD_HDR_FLUSH];
  wire [CTX_W-1:0] crot_ctx_s1;
  wire [CTX_W-1:0] crot_ctx_next_s1;

  // a flushing item reads an undefined word and replaces it
  wire [FW-1:0] crot_phase_s1 = crot_flush_s1 ? {FW{1'b0}} : crot_ctx_s1[0+:FW];
  wire [FW-1:0] crot_word_s1 = crot_flush_s1 ? {FW{1'b0}} : crot_ctx_s1[FW+:FW];
  wire [FW-1:0] crot_kept_step_s1 = crot_flush_s1 ? {FW{1'b0}} : crot_ctx_s1[2*FW+:FW];
  wire [FW-1:0] crot_step_value_s1 = crot_arm_s1 ? crot_fstep_s1 : crot_kept_step_s1;
  wire [FW-1:0] crot_est_value_s1 = crot_bypass_s1 ? crot_est_freq_s1 : crot_est_rdata_s1;

  // two adds deep: phase plus word beside the update, then each plus the update
  wire [FW-1:0] crot_delta_s1 = (crot_load_s1 ? crot_est_value_s1 : {FW{1'b0}}) +
      (crot_step_s1 ? crot_step_value_s1 : {FW{1'b0}});
  wire [FW-1:0] crot_advance_s1 = crot_phase_s1 + crot_word_s1;
  wire [FW-1:0] crot_word_next_s1 = crot_word_s1 + crot_delta_s1;
  wire [FW-1:0] crot_phase_next_s1 = crot_advance_s1 + crot_delta_s1;

  assign crot_ctx_next_s1 = {crot_step_value_s1, crot_word_next_s1, crot_phase_next_s1};

  mcd_ram_1r1w #(
      .DW(CTX_W),
      .DEPTH(N)
  ) u_ctx (
      .clk(clk),
      .we(crot_vld_s1),
      .waddr(crot_ch_s1),
      .wdata(crot_ctx_next_s1),
      .re(crot_vld_s0),
      .raddr(crot_ch_s0),
      .rdata(crot_ctx_s1)
  );

  // table address
  reg crot_vld_s2;
  reg [MCD_HDR_W-1:0] crot_hdr_s2;
  reg crot_acq_s2;
  reg [2*SW-1:0] crot_sample_s2;
  reg [MF_SIN_ADDR_W+1:0] crot_theta_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crot_vld_s2 <= 1'b0;
      crot_hdr_s2 <= {MCD_HDR_W{1'b0}};
      crot_acq_s2 <= 1'b0;
    end else begin
      crot_vld_s2 <= crot_vld_s1;
      crot_hdr_s2 <= crot_hdr_s1;
      crot_acq_s2 <= crot_acq_s1;
    end
  end

  always @(posedge clk) begin
    crot_sample_s2 <= crot_sample_s1;
    crot_theta_s2  <= crot_phase_s1[FW-1-:MF_SIN_ADDR_W+2];
  end

  // quarter-wave lookup of sine and cosine
  wire [MF_SIN_ADDR_W-1:0] crot_index_s2 = crot_theta_s2[MF_SIN_ADDR_W-1:0];
  wire [MF_SIN_W-1:0] crot_sin_a_s2;
  wire [MF_SIN_W-1:0] crot_sin_b_s2;

  mcd_mf_sin_rom u_sin_a (
      .addr(crot_index_s2),
      .data(crot_sin_a_s2)
  );

  mcd_mf_sin_rom u_sin_b (
      .addr(~crot_index_s2),
      .data(crot_sin_b_s2)
  );

  reg crot_vld_s3;
  reg [MCD_HDR_W-1:0] crot_hdr_s3;
  reg crot_acq_s3;
  reg [2*SW-1:0] crot_sample_s3;
  reg [1:0] crot_quadrant_s3;
  reg [MF_SIN_W-1:0] crot_sin_a_s3;
  reg [MF_SIN_W-1:0] crot_sin_b_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crot_vld_s3 <= 1'b0;
      crot_hdr_s3 <= {MCD_HDR_W{1'b0}};
      crot_acq_s3 <= 1'b0;
    end else begin
      crot_vld_s3 <= crot_vld_s2;
      crot_hdr_s3 <= crot_hdr_s2;
      crot_acq_s3 <= crot_acq_s2;
    end
  end

  always @(posedge clk) begin
    crot_sample_s3 <= crot_sample_s2;
    crot_quadrant_s3 <= crot_theta_s2[MF_SIN_ADDR_W+:2];
    crot_sin_a_s3 <= crot_sin_a_s2;
    crot_sin_b_s3 <= crot_sin_b_s2;
  end

  // quadrant and the pre-adds of the three-multiplier product
  wire signed [TW-1:0] crot_a_s3 = {1'b0, crot_sin_a_s3};
  wire signed [TW-1:0] crot_b_s3 = {1'b0, crot_sin_b_s3};
  reg signed  [TW-1:0] crot_cos_s3;
  reg signed  [TW-1:0] crot_sin_s3;

  always @(*) begin
    case (crot_quadrant_s3)
      2'd0: begin
        crot_cos_s3 = crot_b_s3;
        crot_sin_s3 = crot_a_s3;
      end
      2'd1: begin
        crot_cos_s3 = -crot_a_s3;
        crot_sin_s3 = crot_b_s3;
      end
      2'd2: begin
        crot_cos_s3 = -crot_b_s3;
        crot_sin_s3 = -crot_a_s3;
      end
      default: begin
        crot_cos_s3 = crot_a_s3;
        crot_sin_s3 = -crot_b_s3;
      end
    endcase
  end

  wire signed [SW-1:0] crot_re_s3 = crot_sample_s3[0+:SW];
  wire signed [SW-1:0] crot_im_s3 = crot_sample_s3[SW+:SW];

  reg crot_vld_s4;
  reg [MCD_HDR_W-1:0] crot_hdr_s4;
  reg crot_acq_s4;
  reg signed [SW-1:0] crot_re_s4;
  reg signed [SW-1:0] crot_im_s4;
  reg signed [SW:0] crot_re_im_s4;
  reg signed [TW-1:0] crot_cos_s4;
  reg signed [TW:0] crot_cos_sin_s4;
  reg signed [TW:0] crot_sin_cos_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crot_vld_s4 <= 1'b0;
      crot_hdr_s4 <= {MCD_HDR_W{1'b0}};
      crot_acq_s4 <= 1'b0;
    end else begin
      crot_vld_s4 <= crot_vld_s3;
      crot_hdr_s4 <= crot_hdr_s3;
      crot_acq_s4 <= crot_acq_s3;
    end
  end

  always @(posedge clk) begin
    crot_re_s4 <= crot_re_s3;
    crot_im_s4 <= crot_im_s3;
    crot_re_im_s4 <= {crot_re_s3[SW-1], crot_re_s3} + {crot_im_s3[SW-1], crot_im_s3};
    crot_cos_s4 <= crot_cos_s3;
    crot_cos_sin_s4 <= {crot_cos_s3[TW-1], crot_cos_s3} + {crot_sin_s3[TW-1], crot_sin_s3};
    crot_sin_cos_s4 <= {crot_sin_s3[TW-1], crot_sin_s3} - {crot_cos_s3[TW-1], crot_cos_s3};
  end

  // k1 = c (a + b), k2 = a (s - c), k3 = b (c + s)
  wire [KW-1:0] crot_k1_s4;
  wire [KW-1:0] crot_k2_s4;
  wire [KW-1:0] crot_k3_s4;

  mcd_mul_booth #(
      .A_W  (SW + 1),
      .B_W  (TW),
      .OUT_W(KW)
  ) u_k1 (
      .a   (crot_re_im_s4),
      .b   (crot_cos_s4),
      .prod(crot_k1_s4)
  );

  mcd_mul_booth #(
      .A_W  (SW),
      .B_W  (TW + 1),
      .OUT_W(KW)
  ) u_k2 (
      .a   (crot_re_s4),
      .b   (crot_sin_cos_s4),
      .prod(crot_k2_s4)
  );

  mcd_mul_booth #(
      .A_W  (SW),
      .B_W  (TW + 1),
      .OUT_W(KW)
  ) u_k3 (
      .a   (crot_im_s4),
      .b   (crot_cos_sin_s4),
      .prod(crot_k3_s4)
  );

  reg signed [KW-1:0] crot_k1_s5;
  reg signed [KW-1:0] crot_k2_s5;
  reg signed [KW-1:0] crot_k3_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_vld_s5 <= 1'b0;
      out_hdr_s5 <= {MCD_HDR_W{1'b0}};
      out_acq_s5 <= 1'b0;
    end else begin
      out_vld_s5 <= crot_vld_s4;
      out_hdr_s5 <= crot_hdr_s4;
      out_acq_s5 <= crot_acq_s4;
    end
  end

  always @(posedge clk) begin
    crot_k1_s5 <= crot_k1_s4;
    crot_k2_s5 <= crot_k2_s4;
    crot_k3_s5 <= crot_k3_s4;
  end

  // round half up and saturate
  localparam signed [YW-1:0] HALF = 1 <<< (MF_ROT_FRAC - 1);

  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [YW-1:0] crot_sum_i_s5 = crot_k1_s5 - crot_k3_s5 + HALF;
  wire signed [YW-1:0] crot_sum_q_s5 = crot_k1_s5 + crot_k2_s5 + HALF;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [QW-1:0] crot_shift_i_s5 = crot_sum_i_s5[YW-1:MF_ROT_FRAC];
  wire signed [QW-1:0] crot_shift_q_s5 = crot_sum_q_s5[YW-1:MF_ROT_FRAC];
  wire crot_fits_i_s5 = (crot_shift_i_s5[QW-1:SW-1] == {(QW - SW + 1) {crot_shift_i_s5[QW-1]}});
  wire crot_fits_q_s5 = (crot_shift_q_s5[QW-1:SW-1] == {(QW - SW + 1) {crot_shift_q_s5[QW-1]}});

  always @(posedge clk) begin
    out_i_s6 <= crot_fits_i_s5 ? crot_shift_i_s5[SW-1:0] :
        {crot_shift_i_s5[QW-1], {(SW - 1) {!crot_shift_i_s5[QW-1]}}};
    out_q_s6 <= crot_fits_q_s5 ? crot_shift_q_s5[SW-1:0] :
        {crot_shift_q_s5[QW-1], {(SW - 1) {!crot_shift_q_s5[QW-1]}}};
  end

endmodule
