module mcd_ctl_cls (
    clk,
    rst_n,
    acc_vld,
    acc_ch,
    acc_off,
    acc_lane,
    acc_hit_pre,
    acc_neg,
    acc_dabs,
    acc_p,
    acc_r,
    acc_gdr,
    acc_hold,
    step_vld,
    step_ch,
    step_mf,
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
  input wire acc_vld;
  input wire [MCD_CH_W-1:0] acc_ch;
  input wire acc_off;
  input wire acc_lane;
  input wire acc_hit_pre;
  input wire acc_neg;
  input wire [MCD_CTL_DF_W-1:0] acc_dabs;
  input wire [MCD_CTL_P_W-1:0] acc_p;
  input wire [MCD_CIC_R_W-1:0] acc_r;
  input wire [MCD_CTL_GDR_W-1:0] acc_gdr;
  input wire [MCD_HOLD_W-1:0] acc_hold;

  // signed steps, ahead of the classification
  output reg step_vld;
  output reg [MCD_CH_W-1:0] step_ch;
  output reg [MCD_CTL_MF_STEP_W-1:0] step_mf;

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
  localparam [MCD_CTL_PROD_W-1:0] ROUND_HALF = 51'd65536;

  // c1: low partial product, D2
  // the step multiplier is shared with c1, which never holds a commit in the
  // cycle the next one is accepted, because requests start two cycles apart
  reg c1_vld;
  wire [DW-1:0] mul_a;
  wire [HW-1:0] mul_b;
  wire [MW-1:0] mul_y = mul_a * mul_b;

  reg [MCD_CH_W-1:0] c1_ch;
  reg c1_off;
  reg c1_lane;
  reg c1_hit_pre;
  reg c1_neg;
  reg [DW-1:0] c1_dabs;
  reg [PW-1:0] c1_p;
  reg [MCD_HOLD_W-1:0] c1_hold;
  reg [MW-1:0] c1_m_lo;
  reg [D2W-1:0] c1_d2;

  assign mul_a = c1_vld ? c1_dabs : acc_dabs;
  assign mul_b = c1_vld ? c1_p[PW-1:HW] : acc_p[HW-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c1_vld <= 1'b0;
    end else begin
      c1_vld <= acc_vld;
    end
  end

  always @(posedge clk) begin
    c1_ch <= acc_ch;
    c1_off <= acc_off;
    c1_lane <= acc_lane;
    c1_hit_pre <= acc_hit_pre;
    c1_neg <= acc_neg;
    c1_dabs <= acc_dabs;
    c1_p <= acc_p;
    c1_hold <= acc_hold;
    c1_m_lo <= mul_y;
    c1_d2 <= {1'b0, acc_gdr} + ({{(D2W - MCD_CIC_R_W) {1'b0}}, acc_r} << 2) +
        {{(D2W - MCD_CIC_R_W) {1'b0}}, acc_r} - 18'd5;
  end

  // c2: high partial product, numerator of G
  reg c2_vld;
  reg [MCD_CH_W-1:0] c2_ch;
  reg c2_off;
  reg c2_lane;
  reg c2_hit_pre;
  reg c2_neg;
  reg [PW-1:0] c2_p;
  reg [MCD_HOLD_W-1:0] c2_hold;
  reg [MW-1:0] c2_m_lo;
  reg [MW-1:0] c2_m_hi;
  reg [NUMW-1:0] c2_num;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c2_vld <= 1'b0;
    end else begin
      c2_vld <= c1_vld;
    end
  end

  always @(posedge clk) begin
    c2_ch <= c1_ch;
    c2_off <= c1_off;
    c2_lane <= c1_lane;
    c2_hit_pre <= c1_hit_pre;
    c2_neg <= c1_neg;
    c2_p <= c1_p;
    c2_hold <= c1_hold;
    c2_m_lo <= c1_m_lo;
    c2_m_hi <= mul_y;
    c2_num <= ({{(NUMW - D2W) {1'b0}}, c1_d2} << 17) + {{(NUMW - PW) {1'b0}}, c1_p};
  end

  // c3: product
  reg c3_vld;
  reg [MCD_CH_W-1:0] c3_ch;
  reg c3_off;
  reg c3_lane;
  reg c3_hit_pre;
  reg c3_neg;
  reg [PW-1:0] c3_p;
  reg [MCD_HOLD_W-1:0] c3_hold;
  reg [MCD_CTL_PROD_W-1:0] c3_prod;
  reg [NUMW-1:0] c3_num;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c3_vld <= 1'b0;
    end else begin
      c3_vld <= c2_vld;
    end
  end

  always @(posedge clk) begin
    c3_ch <= c2_ch;
    c3_off <= c2_off;
    c3_lane <= c2_lane;
    c3_hit_pre <= c2_hit_pre;
    c3_neg <= c2_neg;
    c3_p <= c2_p;
    c3_hold <= c2_hold;
    c3_prod <= ({{(MCD_CTL_PROD_W - MW) {1'b0}}, c2_m_hi} << HW) +
        {{(MCD_CTL_PROD_W - MW) {1'b0}}, c2_m_lo};
    c3_num <= c2_num;
  end

  // c4: hitless decision, rounded step magnitude, division set-up
  // a hitless product is at most 0.01 x 2^48, so the magnitude fits its field
  wire c3_hitless = c3_hit_pre && (c3_prod <= MCD_CTL_HITLESS_LIMIT);
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MCD_CTL_PROD_W-1:0] c3_rounded = c3_prod + ROUND_HALF;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NUMW-1:0] c3_den = {{(NUMW - PW - 1) {1'b0}}, c3_p, 1'b0};

  reg c4_hitless;
  reg c4_neg;
  reg [25:0] c4_mag_mf;

  always @(posedge clk) begin
    c4_hitless <= c3_hitless;
    c4_neg <= c3_neg;
    c4_mag_mf <= c3_rounded[17+:26];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_vld <= 1'b0;
      step_ch  <= {MCD_CH_W{1'b0}};
      step_mf  <= 26'd0;
    end else begin
      step_vld <= g_div[0].vld;
      if (g_div[0].vld) begin
        step_ch <= g_div[0].ch;
        step_mf <= !c4_hitless ? 26'd0 : c4_neg ? (~c4_mag_mf + 1'b1) : c4_mag_mf;
      end
    end
  end

  // c4 to c9: restoring division of G, one quotient bit per stage
  // neighbouring stages never hold commits together, so each pair of stages
  // shares one subtractor
  /* verilator lint_off UNUSEDSIGNAL */
  genvar st;
  generate
    for (st = 0; st <= QW; st = st + 1) begin : g_div
      reg vld;
      reg [MCD_CH_W-1:0] ch;
      reg off;
      reg lane;
      reg hitless;
      reg [MCD_HOLD_W-1:0] hold;
      reg [NUMW-1:0] rem;
      reg [NUMW-1:0] den;
      reg [QW-1:0] quot;
      reg sat;

      // shared subtractor of the stage pair
      wire [NUMW-1:0] sub_rem;
      wire [NUMW-1:0] sub_den;
      wire [NUMW:0] sub_diff = {1'b0, sub_rem} - {1'b0, sub_den};
      wire sub_take = ~sub_diff[NUMW];

      if (st == 0) begin : g_setup
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            vld <= 1'b0;
          end else begin
            vld <= c3_vld;
          end
        end
        always @(posedge clk) begin
          ch <= c3_ch;
          off <= c3_off;
          lane <= c3_lane;
          hitless <= c3_hitless;
          hold <= c3_hold;
          rem <= c3_num;
          den <= c3_den;
          quot <= {QW{1'b0}};
          sat <= (c3_num >= (c3_den << QW));
        end
      end else begin : g_step
        localparam integer QB = QW - st;
        localparam integer PAIR = (st - 1) / 2;
        wire take = g_div[2*PAIR].sub_take;
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            vld <= 1'b0;
          end else begin
            vld <= g_div[st-1].vld;
          end
        end
        always @(posedge clk) begin
          ch <= g_div[st-1].ch;
          off <= g_div[st-1].off;
          lane <= g_div[st-1].lane;
          hitless <= g_div[st-1].hitless;
          hold <= g_div[st-1].hold;
          den <= g_div[st-1].den;
          sat <= g_div[st-1].sat;
          rem <= take ? g_div[2*PAIR].sub_diff[NUMW-1:0] : g_div[st-1].rem;
          quot <= g_div[st-1].quot | ({{(QW - 1) {1'b0}}, take} << QB);
        end
      end

      // stage 2k computes bit 4 - 2k, stage 2k + 1 bit 3 - 2k
      if (st % 2 == 0 && st < QW) begin : g_pair
        localparam integer QB_EVEN = QW - 1 - st;
        if (st + 1 < QW) begin : g_two
          wire odd = g_div[st+1].vld;
          assign sub_rem = odd ? g_div[st+1].rem : rem;
          assign sub_den = odd ? (g_div[st+1].den << (QB_EVEN - 1)) : (den << QB_EVEN);
        end else begin : g_one
          assign sub_rem = rem;
          assign sub_den = den << QB_EVEN;
        end
      end else begin : g_none
        assign sub_rem = {NUMW{1'b0}};
        assign sub_den = {NUMW{1'b0}};
      end
    end
  endgenerate
  /* verilator lint_on UNUSEDSIGNAL */

  assign cls_vld = g_div[QW].vld;
  assign cls_ch = g_div[QW].ch;
  assign cls_off = g_div[QW].off;
  assign cls_lane = g_div[QW].lane;
  assign cls_hitless = g_div[QW].hitless;
  assign cls_hold = g_div[QW].hold;
  assign cls_gdelay = g_div[QW].sat ? {QW{1'b1}} : g_div[QW].quot;

endmodule
