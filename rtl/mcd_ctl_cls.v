module mcd_ctl_cls (
    input wire clk,
    input wire rst_n,

    // accepted commit
    input wire        acc_vld,
    input wire [ 4:0] acc_ch,
    input wire        acc_off,
    input wire        acc_lane,
    input wire        acc_hit_pre,
    input wire [31:0] acc_dfreq,
    input wire [27:0] acc_p,
    input wire [ 6:0] acc_r,
    input wire [ 2:0] acc_hb,
    input wire [ 2:0] acc_hold,

    // classified commit
    output wire        cls_vld,
    output wire [ 4:0] cls_ch,
    output wire        cls_off,
    output wire        cls_lane,
    output wire        cls_hitless,
    output wire [ 2:0] cls_hold,
    output wire [31:0] cls_fstep,
    output wire [ 7:0] cls_gdelay
);

  `include "mcd_defs.vh"
  `include "mcd_ctl_defs.vh"

  localparam integer PW = MCD_CTL_P_W;
  localparam integer NUMW = MCD_CTL_GD_NUM_W;

  // chflt, interpolator group delay per halfband count, half lane samples
  function [MCD_CTL_GD_TAB_W-1:0] gd_chflt2;
    input [MCD_HB_W-1:0] hb;
    begin
      case (hb)
        3'd0: gd_chflt2 = MCD_CTL_GD_CHFLT2_0[MCD_CTL_GD_TAB_W-1:0];
        3'd1: gd_chflt2 = MCD_CTL_GD_CHFLT2_1[MCD_CTL_GD_TAB_W-1:0];
        3'd2: gd_chflt2 = MCD_CTL_GD_CHFLT2_2[MCD_CTL_GD_TAB_W-1:0];
        3'd3: gd_chflt2 = MCD_CTL_GD_CHFLT2_3[MCD_CTL_GD_TAB_W-1:0];
        default: gd_chflt2 = MCD_CTL_GD_CHFLT2_4[MCD_CTL_GD_TAB_W-1:0];
      endcase
    end
  endfunction

  // c1: magnitude of the step
  reg c1_vld;
  reg [MCD_CH_W-1:0] c1_ch;
  reg c1_off;
  reg c1_lane;
  reg c1_hit_pre;
  reg c1_neg;
  reg [MCD_FREQ_W-1:0] c1_dabs;
  reg [PW-1:0] c1_p;
  reg [MCD_CIC_R_W-1:0] c1_r;
  reg [MCD_HB_W-1:0] c1_hb;
  reg [MCD_HOLD_W-1:0] c1_hold;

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
    c1_neg <= acc_dfreq[MCD_FREQ_W-1];
    c1_dabs <= acc_dfreq[MCD_FREQ_W-1] ? (~acc_dfreq + 1'b1) : acc_dfreq;
    c1_p <= acc_p;
    c1_r <= acc_r;
    c1_hb <= acc_hb;
    c1_hold <= acc_hold;
  end

  // c2: partial products of abs(dfreq) x p, group delay product
  wire c1_small = (c1_dabs < (32'd1 << MCD_CTL_DF_W));

  reg c2_vld;
  reg [MCD_CH_W-1:0] c2_ch;
  reg c2_off;
  reg c2_lane;
  reg c2_hit_pre;
  reg c2_neg;
  reg [MCD_CTL_DF_W+MCD_CTL_PHALF_W-1:0] c2_m_hi;
  reg [MCD_CTL_DF_W+MCD_CTL_PHALF_W-1:0] c2_m_lo;
  reg [PW-1:0] c2_p;
  reg [16:0] c2_gd_rmul;
  reg [9:0] c2_gd_cic;
  reg [MCD_HOLD_W-1:0] c2_hold;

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
    c2_hit_pre <= c1_hit_pre & c1_small;
    c2_neg <= c1_neg;
    c2_m_hi <= c1_dabs[MCD_CTL_DF_W-1:0] * c1_p[PW-1:MCD_CTL_PHALF_W];
    c2_m_lo <= c1_dabs[MCD_CTL_DF_W-1:0] * c1_p[MCD_CTL_PHALF_W-1:0];
    c2_p <= c1_p;
    c2_gd_rmul <= c1_r * gd_chflt2(c1_hb);
    c2_gd_cic <= ({3'd0, c1_r} << 2) + {3'd0, c1_r} - 10'd5;
    c2_hold <= c1_hold;
  end

  // c3: product and group delay numerator
  reg c3_vld;
  reg [MCD_CH_W-1:0] c3_ch;
  reg c3_off;
  reg c3_lane;
  reg c3_hit_pre;
  reg c3_neg;
  reg [MCD_CTL_PROD_W-1:0] c3_prod;
  reg [PW-1:0] c3_p;
  reg [17:0] c3_d2;
  reg [MCD_HOLD_W-1:0] c3_hold;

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
    c3_prod <= ({14'd0, c2_m_hi} << MCD_CTL_PHALF_W) + {14'd0, c2_m_lo};
    c3_p <= c2_p;
    c3_d2 <= {1'b0, c2_gd_rmul} + {8'd0, c2_gd_cic};
    c3_hold <= c2_hold;
  end

  // c4: hitless decision and step, division set-up
  // a hitless step is below 0.01 x 2^32, so the magnitude fits 32 bits
  wire [31:0] c3_mag32 = c3_prod[47:16];
  wire c3_hitless = c3_hit_pre && (c3_prod <= MCD_CTL_HITLESS_LIMIT);

  wire [NUMW-1:0] c3_num = ({16'd0, c3_d2} << 16) + {{(NUMW - PW) {1'b0}}, c3_p};
  wire [NUMW-1:0] c3_den = {{(NUMW - PW - 1) {1'b0}}, c3_p, 1'b0};

  // c4 to c9: restoring division, one quotient bit per stage after set-up
  // the last stage keeps a remainder and divisor that nothing reads
  /* verilator lint_off UNUSEDSIGNAL */
  genvar st;
  generate
    for (st = 0; st <= MCD_CTL_GD_Q_W; st = st + 1) begin : g_div
      reg vld;
      reg [MCD_CH_W-1:0] ch;
      reg off;
      reg lane;
      reg hitless;
      reg [31:0] fstep;
      reg [MCD_HOLD_W-1:0] hold;
      reg [NUMW-1:0] rem;
      reg [NUMW-1:0] den;
      reg [MCD_CTL_GD_Q_W-1:0] quot;
      reg sat;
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
          fstep <= !c3_hitless ? 32'd0 : c3_neg ? (~c3_mag32 + 1'b1) : c3_mag32;
          hold <= c3_hold;
          rem <= c3_num;
          den <= c3_den;
          quot <= {MCD_CTL_GD_Q_W{1'b0}};
          sat <= (c3_num >= (c3_den << MCD_CTL_GD_Q_W));
        end
      end else begin : g_step
        localparam integer QB = MCD_CTL_GD_Q_W - st;
        wire [NUMW-1:0] den_sh = g_div[st-1].den << QB;
        wire take = (g_div[st-1].rem >= den_sh);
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
          fstep <= g_div[st-1].fstep;
          hold <= g_div[st-1].hold;
          den <= g_div[st-1].den;
          sat <= g_div[st-1].sat;
          rem <= take ? g_div[st-1].rem - den_sh : g_div[st-1].rem;
          quot <= g_div[st-1].quot | ({{(MCD_CTL_GD_Q_W - 1) {1'b0}}, take} << QB);
        end
      end
    end
  endgenerate

  /* verilator lint_on UNUSEDSIGNAL */

  assign cls_vld = g_div[MCD_CTL_GD_Q_W].vld;
  assign cls_ch = g_div[MCD_CTL_GD_Q_W].ch;
  assign cls_off = g_div[MCD_CTL_GD_Q_W].off;
  assign cls_lane = g_div[MCD_CTL_GD_Q_W].lane;
  assign cls_hitless = g_div[MCD_CTL_GD_Q_W].hitless;
  assign cls_hold = g_div[MCD_CTL_GD_Q_W].hold;
  assign cls_fstep = g_div[MCD_CTL_GD_Q_W].fstep;
  wire [MCD_CTL_GD_Q_W-1:0] gd_quot = g_div[MCD_CTL_GD_Q_W].sat ?
      {MCD_CTL_GD_Q_W{1'b1}} : g_div[MCD_CTL_GD_Q_W].quot;
  assign cls_gdelay = MCD_CTL_GD_POST[MCD_CTL_GD_W-1:0] +
      {{(MCD_CTL_GD_W - MCD_CTL_GD_Q_W) {1'b0}}, gd_quot};

endmodule
