module mcd_ctl_cls (
    clk,
    rst_n,
    adm_acc_vld,
    adm_acc_ch,
    adm_acc_off,
    adm_acc_lane,
    adm_acc_hit_pre,
    adm_acc_neg,
    adm_acc_dfreq_abs,
    adm_acc_p,
    adm_acc_r,
    adm_acc_r_gd2,
    adm_acc_hold,
    cls_step_vld,
    cls_step_ch,
    cls_step_mf,
    cls_vld,
    cls_ch,
    cls_off,
    cls_lane,
    cls_hitless,
    cls_hold,
    cls_gdelay
);

  `include "mcd_defs.vh"
  `include "mcd_ctl_defs.vh"

  input wire clk;
  input wire rst_n;

  // accepted commit
  input wire adm_acc_vld;
  input wire [MCD_CH_W-1:0] adm_acc_ch;
  input wire adm_acc_off;
  input wire adm_acc_lane;
  input wire adm_acc_hit_pre;
  input wire adm_acc_neg;
  input wire [MCD_CTL_DF_W-1:0] adm_acc_dfreq_abs;
  input wire [MCD_CTL_P_W-1:0] adm_acc_p;
  input wire [MCD_CIC_R_W-1:0] adm_acc_r;
  input wire [MCD_CTL_R_GD2_W-1:0] adm_acc_r_gd2;
  input wire [MCD_HOLD_W-1:0] adm_acc_hold;

  // signed steps, ahead of the classification
  output wire cls_step_vld;
  output wire [MCD_CH_W-1:0] cls_step_ch;
  output wire [MCD_CTL_MF_STEP_W-1:0] cls_step_mf;

  // classified commit
  output wire cls_vld;
  output wire [MCD_CH_W-1:0] cls_ch;
  output wire cls_off;
  output wire cls_lane;
  output wire cls_hitless;
  output wire [MCD_HOLD_W-1:0] cls_hold;
  output wire [MCD_CTL_GD_Q_W-1:0] cls_gdelay;

  localparam integer PW = MCD_CTL_P_W;
  localparam integer HW = MCD_CTL_PHALF_W;
  localparam integer DW = MCD_CTL_DF_W;
  localparam integer NUMW = MCD_CTL_GD_NUM_W;
  localparam integer QW = MCD_CTL_GD_Q_W;
  localparam integer D2W = MCD_CTL_D2_W;
  localparam integer MW = DW + HW;
  localparam integer SW = MCD_CTL_MF_STEP_W;
  localparam [D2W-1:0] CIC_STAGES = MCD_CTL_CIC_STAGES[D2W-1:0];
  localparam [MCD_CTL_PROD_W-1:0] ROUND_HALF = {{(MCD_CTL_PROD_W - 1) {1'b0}}, 1'b1} <<
      (MCD_CTL_STEP_SHIFT - 1);

  // s5: low partial product, D2
  // the step multiplier is shared with s5, which never holds a commit in the
  // cycle the next one is accepted, because requests start two cycles apart
  reg cls_vld_s5;
  wire [DW-1:0] cls_mul_a;
  wire [HW-1:0] cls_mul_b;
  wire [MW-1:0] cls_product = cls_mul_a * cls_mul_b;

  reg [MCD_CH_W-1:0] cls_ch_s5;
  reg cls_off_s5;
  reg cls_lane_s5;
  reg cls_hit_pre_s5;
  reg cls_neg_s5;
  reg [DW-1:0] cls_dfreq_abs_s5;
  reg [PW-1:0] cls_p_s5;
  reg [MCD_HOLD_W-1:0] cls_hold_s5;
  reg [MW-1:0] cls_m_lo_s5;
  reg [D2W-1:0] cls_d2_s5;

  // D2 = 5 (R - 1) + R x GD2[hb]
  wire [D2W-1:0] cls_r_wide = {{(D2W - MCD_CIC_R_W) {1'b0}}, adm_acc_r};

  assign cls_mul_a = cls_vld_s5 ? cls_dfreq_abs_s5 : adm_acc_dfreq_abs;
  assign cls_mul_b = cls_vld_s5 ? cls_p_s5[PW-1:HW] : adm_acc_p[HW-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cls_vld_s5 <= 1'b0;
    end else begin
      cls_vld_s5 <= adm_acc_vld;
    end
  end

  always @(posedge clk) begin
    cls_ch_s5 <= adm_acc_ch;
    cls_off_s5 <= adm_acc_off;
    cls_lane_s5 <= adm_acc_lane;
    cls_hit_pre_s5 <= adm_acc_hit_pre;
    cls_neg_s5 <= adm_acc_neg;
    cls_dfreq_abs_s5 <= adm_acc_dfreq_abs;
    cls_p_s5 <= adm_acc_p;
    cls_hold_s5 <= adm_acc_hold;
    cls_m_lo_s5 <= cls_product;
    cls_d2_s5 <= {1'b0, adm_acc_r_gd2} + (cls_r_wide * CIC_STAGES) - CIC_STAGES;
  end

  // s6: high partial product, numerator of G
  reg cls_vld_s6;
  reg [MCD_CH_W-1:0] cls_ch_s6;
  reg cls_off_s6;
  reg cls_lane_s6;
  reg cls_hit_pre_s6;
  reg cls_neg_s6;
  reg [PW-1:0] cls_p_s6;
  reg [MCD_HOLD_W-1:0] cls_hold_s6;
  reg [MW-1:0] cls_m_lo_s6;
  reg [MW-1:0] cls_m_hi_s6;
  reg [NUMW-1:0] cls_num_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cls_vld_s6 <= 1'b0;
    end else begin
      cls_vld_s6 <= cls_vld_s5;
    end
  end

  always @(posedge clk) begin
    cls_ch_s6 <= cls_ch_s5;
    cls_off_s6 <= cls_off_s5;
    cls_lane_s6 <= cls_lane_s5;
    cls_hit_pre_s6 <= cls_hit_pre_s5;
    cls_neg_s6 <= cls_neg_s5;
    cls_p_s6 <= cls_p_s5;
    cls_hold_s6 <= cls_hold_s5;
    cls_m_lo_s6 <= cls_m_lo_s5;
    cls_m_hi_s6 <= cls_product;
    cls_num_s6 <= ({{(NUMW - D2W) {1'b0}}, cls_d2_s5} << MCD_CTL_GD_SHIFT) + {{(NUMW - PW) {1'b0}}, cls_p_s5};
  end

  // s7: product
  reg cls_vld_s7;
  reg [MCD_CH_W-1:0] cls_ch_s7;
  reg cls_off_s7;
  reg cls_lane_s7;
  reg cls_hit_pre_s7;
  reg cls_neg_s7;
  reg [PW-1:0] cls_p_s7;
  reg [MCD_HOLD_W-1:0] cls_hold_s7;
  reg [MCD_CTL_PROD_W-1:0] cls_prod_s7;
  reg [NUMW-1:0] cls_num_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cls_vld_s7 <= 1'b0;
    end else begin
      cls_vld_s7 <= cls_vld_s6;
    end
  end

  always @(posedge clk) begin
    cls_ch_s7 <= cls_ch_s6;
    cls_off_s7 <= cls_off_s6;
    cls_lane_s7 <= cls_lane_s6;
    cls_hit_pre_s7 <= cls_hit_pre_s6;
    cls_neg_s7 <= cls_neg_s6;
    cls_p_s7 <= cls_p_s6;
    cls_hold_s7 <= cls_hold_s6;
    cls_prod_s7 <= ({{(MCD_CTL_PROD_W - MW) {1'b0}}, cls_m_hi_s6} << HW) +
        {{(MCD_CTL_PROD_W - MW) {1'b0}}, cls_m_lo_s6};
    cls_num_s7 <= cls_num_s6;
  end

  // s8: hitless decision, rounded step magnitude, division set-up
  // a hitless product is at most 0.01 x 2^48, so the magnitude fits its field
  wire cls_hitless_s7 = cls_hit_pre_s7 && (cls_prod_s7 <= MCD_CTL_HITLESS_LIMIT);
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MCD_CTL_PROD_W-1:0] cls_rounded_s7 = cls_prod_s7 + ROUND_HALF;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NUMW-1:0] cls_den_s7 = {{(NUMW - PW - 1) {1'b0}}, cls_p_s7, 1'b0};

  reg cls_hitless_s8;
  reg cls_neg_s8;
  reg [SW-1:0] cls_step_mag_s8;

  always @(posedge clk) begin
    cls_hitless_s8 <= cls_hitless_s7;
    cls_neg_s8 <= cls_neg_s7;
    cls_step_mag_s8 <= cls_rounded_s7[MCD_CTL_STEP_SHIFT+:SW];
  end

  reg cls_step_vld_s9;
  reg [MCD_CH_W-1:0] cls_step_ch_s9;
  reg [SW-1:0] cls_step_mf_s9;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cls_step_vld_s9 <= 1'b0;
      cls_step_ch_s9  <= {MCD_CH_W{1'b0}};
      cls_step_mf_s9  <= {SW{1'b0}};
    end else begin
      cls_step_vld_s9 <= g_div[0].cls_div_vld_q;
      if (g_div[0].cls_div_vld_q) begin
        cls_step_ch_s9 <= g_div[0].cls_div_ch_q;
        cls_step_mf_s9 <= !cls_hitless_s8 ? {SW{1'b0}} :
             cls_neg_s8 ? (~cls_step_mag_s8 + 1'b1) : cls_step_mag_s8;
      end
    end
  end

  assign cls_step_vld = cls_step_vld_s9;
  assign cls_step_ch  = cls_step_ch_s9;
  assign cls_step_mf  = cls_step_mf_s9;

  // s8 to s13: restoring division of G, one quotient bit per stage
  // neighbouring stages never hold commits together, so each pair of stages
  // shares one subtractor
  genvar st;
  generate
    for (st = 0; st <= QW; st = st + 1) begin : g_div
      reg cls_div_vld_q;
      reg [MCD_CH_W-1:0] cls_div_ch_q;
      reg cls_div_off_q;
      reg cls_div_lane_q;
      reg cls_div_hitless_q;
      reg [MCD_HOLD_W-1:0] cls_div_hold_q;
      // the last stage keeps its remainder and divisor, which nothing reads
      /* verilator lint_off UNUSEDSIGNAL */
      reg [NUMW-1:0] cls_div_rem_q;
      reg [NUMW-1:0] cls_div_den_q;
      /* verilator lint_on UNUSEDSIGNAL */
      reg [QW-1:0] cls_div_quot_q;
      reg cls_div_sat_q;

      if (st == 0) begin : g_setup
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            cls_div_vld_q <= 1'b0;
          end else begin
            cls_div_vld_q <= cls_vld_s7;
          end
        end
        always @(posedge clk) begin
          cls_div_ch_q <= cls_ch_s7;
          cls_div_off_q <= cls_off_s7;
          cls_div_lane_q <= cls_lane_s7;
          cls_div_hitless_q <= cls_hitless_s7;
          cls_div_hold_q <= cls_hold_s7;
          cls_div_rem_q <= cls_num_s7;
          cls_div_den_q <= cls_den_s7;
          cls_div_quot_q <= {QW{1'b0}};
          cls_div_sat_q <= (cls_num_s7 >= (cls_den_s7 << QW));
        end
      end else begin : g_step
        localparam integer QB = QW - st;
        localparam integer PAIR = (st - 1) / 2;
        wire cls_div_take = g_div[2*PAIR].g_pair.cls_sub_take;
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            cls_div_vld_q <= 1'b0;
          end else begin
            cls_div_vld_q <= g_div[st-1].cls_div_vld_q;
          end
        end
        always @(posedge clk) begin
          cls_div_ch_q <= g_div[st-1].cls_div_ch_q;
          cls_div_off_q <= g_div[st-1].cls_div_off_q;
          cls_div_lane_q <= g_div[st-1].cls_div_lane_q;
          cls_div_hitless_q <= g_div[st-1].cls_div_hitless_q;
          cls_div_hold_q <= g_div[st-1].cls_div_hold_q;
          cls_div_den_q <= g_div[st-1].cls_div_den_q;
          cls_div_sat_q <= g_div[st-1].cls_div_sat_q;
          cls_div_rem_q <= cls_div_take ? g_div[2*PAIR].g_pair.cls_sub_diff[NUMW-1:0] :
              g_div[st-1].cls_div_rem_q;
          cls_div_quot_q <= g_div[st-1].cls_div_quot_q | ({{(QW - 1) {1'b0}}, cls_div_take} << QB);
        end
      end

      // shared subtractor, stage 2k computes bit 4 - 2k, stage 2k + 1 bit 3 - 2k
      if (st % 2 == 0 && st < QW) begin : g_pair
        localparam integer QB_EVEN = QW - 1 - st;
        wire [NUMW-1:0] cls_sub_rem;
        wire [NUMW-1:0] cls_sub_den;
        wire [NUMW:0] cls_sub_diff = {1'b0, cls_sub_rem} - {1'b0, cls_sub_den};
        wire cls_sub_take = ~cls_sub_diff[NUMW];
        if (st + 1 < QW) begin : g_two
          wire cls_div_odd = g_div[st+1].cls_div_vld_q;
          assign cls_sub_rem = cls_div_odd ? g_div[st+1].cls_div_rem_q : cls_div_rem_q;
          assign cls_sub_den = cls_div_odd ? (g_div[st+1].cls_div_den_q << (QB_EVEN - 1)) :
              (cls_div_den_q << QB_EVEN);
        end else begin : g_one
          assign cls_sub_rem = cls_div_rem_q;
          assign cls_sub_den = cls_div_den_q << QB_EVEN;
        end
      end
    end
  endgenerate

  assign cls_vld = g_div[QW].cls_div_vld_q;
  assign cls_ch = g_div[QW].cls_div_ch_q;
  assign cls_off = g_div[QW].cls_div_off_q;
  assign cls_lane = g_div[QW].cls_div_lane_q;
  assign cls_hitless = g_div[QW].cls_div_hitless_q;
  assign cls_hold = g_div[QW].cls_div_hold_q;
  assign cls_gdelay = g_div[QW].cls_div_sat_q ? {QW{1'b1}} : g_div[QW].cls_div_quot_q;

endmodule
