module mcd_mf #(
    parameter integer NUM_CHANNELS = 8,
    parameter integer LANE = 0
) (
    input wire clk,
    input wire rst_n,

    input wire tim_vld,
    input wire [12:0] tim_hdr,
    input wire [17:0] tim_i,
    input wire [17:0] tim_q,

    input wire ctl_mf_load_vld,
    // channel bits above the build's channel count are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [4:0] ctl_mf_load_ch,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [5:0] ctl_mf_load_rolloff,
    input wire [0:0] ctl_mf_load_lane,

    // coarse derotator updates, not used until the derotator is built
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [NUM_CHANNELS*32-1:0] ctl_mf_fstep,
    input wire [ NUM_CHANNELS*8-1:0] ctl_mf_gdelay,
    input wire                       car_est_vld,
    input wire [                4:0] car_est_ch,
    input wire [                3:0] car_est_epoch,
    input wire [                1:0] car_est_rcnt,
    input wire [                7:0] car_est_sym,
    input wire [               31:0] car_est_freq,
    /* verilator lint_on UNUSEDSIGNAL */

    output reg mf_vld,
    output reg [12:0] mf_hdr,
    output reg [17:0] mf_i,
    output reg [17:0] mf_q
);

  `include "mcd_defs.vh"
  `include "mcd_mf_defs.vh"

  localparam integer N = NUM_CHANNELS;
  localparam integer AW = (N > 1) ? $clog2(N) : 1;
  localparam integer SW = MCD_SW;
  localparam integer PW = SW + 1;
  localparam integer CW = MF_COEF_W;
  localparam integer MW = PW + CW;
  localparam integer W = MF_ACC_W;
  localparam integer TAPS = MF_TAPS;
  localparam integer PAIRS = MF_PAIRS;
  localparam integer LINE_W = (TAPS - 1) * 2 * SW;
  localparam integer COEF_W = PAIRS * CW;
  localparam [MCD_LANE_W-1:0] LANE_ID = LANE[MCD_LANE_W-1:0];

  // input register
  reg mf_vld_s0;
  reg [MCD_HDR_W-1:0] mf_hdr_s0;
  reg [2*SW-1:0] mf_sample_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_vld_s0 <= 1'b0;
      mf_hdr_s0 <= {MCD_HDR_W{1'b0}};
    end else begin
      mf_vld_s0 <= tim_vld;
      mf_hdr_s0 <= tim_hdr;
    end
  end

  always @(posedge clk) begin
    mf_sample_s0 <= {tim_q, tim_i};
  end

  // bank select, flipped by tok and kept through flushes
  reg [N-1:0] mf_bank_q;

  wire [AW-1:0] mf_ch_s0 = mf_hdr_s0[MCD_HDR_CH_LSB+:AW];
  wire mf_tok_s0 = mf_hdr_s0[MCD_HDR_TOK];
  wire mf_bank_s0 = mf_bank_q[mf_ch_s0] ^ mf_tok_s0;

  // coefficient loads
  reg mf_load_vld_l1;
  reg [AW-1:0] mf_load_ch_l1;
  reg [MCD_ROLLOFF_W-1:0] mf_load_rolloff_l1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_load_vld_l1 <= 1'b0;
      mf_load_ch_l1 <= {AW{1'b0}};
      mf_load_rolloff_l1 <= {MCD_ROLLOFF_W{1'b0}};
    end else begin
      mf_load_vld_l1 <= ctl_mf_load_vld && (ctl_mf_load_lane == LANE_ID);
      mf_load_ch_l1 <= ctl_mf_load_ch[AW-1:0];
      mf_load_rolloff_l1 <= ctl_mf_load_rolloff;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_bank_q <= {N{1'b0}};
    end else if (mf_vld_s0 && mf_tok_s0) begin
      mf_bank_q[mf_ch_s0] <= !mf_bank_q[mf_ch_s0];
    end
  end

  wire [COEF_W-1:0] mf_load_coef_l1;

  mcd_mf_coef_rom u_rom (
      .rolloff(mf_load_rolloff_l1),
      .coef(mf_load_coef_l1)
  );

  reg mf_load_vld_l2;
  reg [AW:0] mf_load_addr_l2;
  reg [COEF_W-1:0] mf_load_coef_l2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_load_vld_l2  <= 1'b0;
      mf_load_addr_l2 <= {(AW + 1) {1'b0}};
    end else begin
      mf_load_vld_l2  <= mf_load_vld_l1;
      mf_load_addr_l2 <= {!mf_bank_q[mf_load_ch_l1], mf_load_ch_l1};
    end
  end

  always @(posedge clk) begin
    mf_load_coef_l2 <= mf_load_coef_l1;
  end

  // coefficient banks
  wire [COEF_W-1:0] mf_coef_s1;

  mcd_ram_1r1w #(
      .DW(COEF_W),
      .DEPTH(2 << AW)
  ) u_coef (
      .clk(clk),
      .we(mf_load_vld_l2),
      .waddr(mf_load_addr_l2),
      .wdata(mf_load_coef_l2),
      .re(mf_vld_s0),
      .raddr({mf_bank_s0, mf_ch_s0}),
      .rdata(mf_coef_s1)
  );

  // delay line context
  reg mf_vld_s1;
  reg [MCD_HDR_W-1:0] mf_hdr_s1;
  reg [2*SW-1:0] mf_sample_s1;

  wire [AW-1:0] mf_ch_s1 = mf_hdr_s1[MCD_HDR_CH_LSB+:AW];
  wire mf_flush_s1 = mf_hdr_s1[MCD_HDR_FLUSH];
  wire [LINE_W-1:0] mf_line_s1;
  wire [TAPS*2*SW-1:0] mf_taps_s1 = {(mf_flush_s1 ? {LINE_W{1'b0}} : mf_line_s1), mf_sample_s1};

  mcd_ram_1r1w #(
      .DW(LINE_W),
      .DEPTH(N)
  ) u_line (
      .clk(clk),
      .we(mf_vld_s1),
      .waddr(mf_ch_s1),
      .wdata(mf_taps_s1[LINE_W-1:0]),
      .re(mf_vld_s0),
      .raddr(mf_ch_s0),
      .rdata(mf_line_s1)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_vld_s1 <= 1'b0;
      mf_hdr_s1 <= {MCD_HDR_W{1'b0}};
    end else begin
      mf_vld_s1 <= mf_vld_s0;
      mf_hdr_s1 <= mf_hdr_s0;
    end
  end

  always @(posedge clk) begin
    mf_sample_s1 <= mf_sample_s0;
  end

  // fold
  reg mf_vld_s2;
  reg [MCD_HDR_W-1:0] mf_hdr_s2;
  reg [COEF_W-1:0] mf_coef_s2;
  reg [PAIRS*2*PW-1:0] mf_pre_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_vld_s2 <= 1'b0;
      mf_hdr_s2 <= {MCD_HDR_W{1'b0}};
    end else begin
      mf_vld_s2 <= mf_vld_s1;
      mf_hdr_s2 <= mf_hdr_s1;
    end
  end

  always @(posedge clk) begin
    mf_coef_s2 <= mf_coef_s1;
  end

  genvar pair;
  genvar part;
  generate
    for (part = 0; part < 2; part = part + 1) begin : g_fold_part
      for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_fold
        if (pair == PAIRS - 1) begin : g_centre
          wire [SW-1:0] centre = mf_taps_s1[(pair*2+part)*SW+:SW];

          always @(posedge clk) begin
            mf_pre_s2[(pair*2+part)*PW+:PW] <= {centre[SW-1], centre};
          end
        end else begin : g_pair
          wire [SW-1:0] outer = mf_taps_s1[(pair*2+part)*SW+:SW];
          wire [SW-1:0] inner = mf_taps_s1[((TAPS-1-pair)*2+part)*SW+:SW];

          always @(posedge clk) begin
            mf_pre_s2[(pair*2+part)*PW+:PW] <= {outer[SW-1], outer} + {inner[SW-1], inner};
          end
        end
      end
    end
  endgenerate

  // multiply
  reg mf_vld_s3;
  reg [MCD_HDR_W-1:0] mf_hdr_s3;
  reg [PAIRS*W-1:0] mf_prod_i_s3;
  reg [PAIRS*W-1:0] mf_prod_q_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_vld_s3 <= 1'b0;
      mf_hdr_s3 <= {MCD_HDR_W{1'b0}};
    end else begin
      mf_vld_s3 <= mf_vld_s2;
      mf_hdr_s3 <= mf_hdr_s2;
    end
  end

  generate
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_mul
      wire signed [CW-1:0] coef = mf_coef_s2[pair*CW+:CW];
      wire signed [PW-1:0] pre_i = mf_pre_s2[(pair*2)*PW+:PW];
      wire signed [PW-1:0] pre_q = mf_pre_s2[(pair*2+1)*PW+:PW];
      wire signed [MW-1:0] prod_i = pre_i * coef;
      wire signed [MW-1:0] prod_q = pre_q * coef;

      always @(posedge clk) begin
        mf_prod_i_s3[pair*W+:W] <= {{(W - MW) {prod_i[MW-1]}}, prod_i};
        mf_prod_q_s3[pair*W+:W] <= {{(W - MW) {prod_q[MW-1]}}, prod_q};
      end
    end
  endgenerate

  // adder trees
  wire mf_vld_s6;
  wire [MCD_HDR_W-1:0] mf_hdr_s6;
  wire [W-1:0] mf_sum_i_s6;
  wire [W-1:0] mf_sum_q_s6;
  wire mf_unused_vld_s6;
  wire [0:0] mf_unused_tag_s6;

  mcd_chflt_tree #(
      .NUM  (PAIRS),
      .W    (W),
      .TAG_W(MCD_HDR_W)
  ) u_tree_i (
      .clk(clk),
      .rst_n(rst_n),
      .in_vld(mf_vld_s3),
      .in_tag(mf_hdr_s3),
      .in_terms(mf_prod_i_s3),
      .out_vld(mf_vld_s6),
      .out_tag(mf_hdr_s6),
      .out_sum(mf_sum_i_s6)
  );

  mcd_chflt_tree #(
      .NUM  (PAIRS),
      .W    (W),
      .TAG_W(1)
  ) u_tree_q (
      .clk(clk),
      .rst_n(rst_n),
      .in_vld(1'b0),
      .in_tag(1'b0),
      .in_terms(mf_prod_q_s3),
      .out_vld(mf_unused_vld_s6),
      .out_tag(mf_unused_tag_s6),
      .out_sum(mf_sum_q_s6)
  );

  // round and saturate
  wire [SW-1:0] mf_y_i_s6;
  wire [SW-1:0] mf_y_q_s6;

  mcd_chflt_round #(
      .W(W),
      .FRAC(MF_FRAC),
      .OUT_W(SW)
  ) u_round_i (
      .sum(mf_sum_i_s6),
      .y  (mf_y_i_s6)
  );

  mcd_chflt_round #(
      .W(W),
      .FRAC(MF_FRAC),
      .OUT_W(SW)
  ) u_round_q (
      .sum(mf_sum_q_s6),
      .y  (mf_y_q_s6)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_vld <= 1'b0;
      mf_hdr <= {MCD_HDR_W{1'b0}};
    end else begin
      mf_vld <= mf_vld_s6;
      mf_hdr <= mf_hdr_s6;
    end
  end

  always @(posedge clk) begin
    mf_i <= mf_y_i_s6;
    mf_q <= mf_y_q_s6;
  end

endmodule
