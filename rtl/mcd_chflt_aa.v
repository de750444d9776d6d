module mcd_chflt_aa #(
    parameter integer NUM_CHANNELS = 8
) (
    input wire clk,
    input wire rst_n,

    input wire aa_in_vld,
    input wire [12:0] aa_in_hdr,
    input wire [2:0] aa_in_set,
    input wire [17:0] aa_in_i,
    input wire [17:0] aa_in_q,

    output reg aa_out_vld,
    output reg [12:0] aa_out_hdr,
    output reg [17:0] aa_out_i,
    output reg [17:0] aa_out_q
);

  `include "mcd_defs.vh"
  `include "mcd_chflt_defs.vh"

  localparam integer N = NUM_CHANNELS;
  localparam integer AW = (N > 1) ? $clog2(N) : 1;
  localparam integer SW = MCD_SW;
  localparam integer PW = SW + 1;
  localparam integer FW = CHFLT_AA_FIELD_W;
  localparam integer W = CHFLT_AA_ACC_W;
  localparam integer TAPS = CHFLT_AA_TAPS;
  localparam integer PAIRS = CHFLT_AA_PAIRS;
  localparam integer LINE_W = (TAPS - 1) * 2 * SW;

  wire [AW-1:0] aa_in_ch = aa_in_hdr[MCD_HDR_CH_LSB+:AW];

  reg aa_vld_s1;
  reg [MCD_HDR_W-1:0] aa_hdr_s1;
  reg [CHFLT_SET_W-1:0] aa_set_s1;
  reg [2*SW-1:0] aa_sample_s1;

  wire [AW-1:0] aa_ch_s1 = aa_hdr_s1[MCD_HDR_CH_LSB+:AW];
  wire aa_flush_s1 = aa_hdr_s1[MCD_HDR_FLUSH];
  wire [LINE_W-1:0] aa_line_s1;
  wire [TAPS*2*SW-1:0] aa_taps_s1 = {(aa_flush_s1 ? {LINE_W{1'b0}} : aa_line_s1), aa_sample_s1};

  // delay line context
  mcd_ram_1r1w #(
      .DW(LINE_W),
      .DEPTH(N)
  ) u_line (
      .clk(clk),
      .we(aa_vld_s1),
      .waddr(aa_ch_s1),
      .wdata(aa_taps_s1[LINE_W-1:0]),
      .re(aa_in_vld),
      .raddr(aa_in_ch),
      .rdata(aa_line_s1)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aa_vld_s1 <= 1'b0;
      aa_hdr_s1 <= {MCD_HDR_W{1'b0}};
      aa_set_s1 <= {CHFLT_SET_W{1'b0}};
    end else begin
      aa_vld_s1 <= aa_in_vld;
      aa_hdr_s1 <= aa_in_hdr;
      aa_set_s1 <= aa_in_set;
    end
  end

  always @(posedge clk) begin
    aa_sample_s1 <= {aa_in_q, aa_in_i};
  end

  // coefficient set
  // verilator lint_off UNUSEDSIGNAL
  wire [PAIRS*FW-1:0] aa_coef_s1;
  // verilator lint_on UNUSEDSIGNAL

  mcd_chflt_aa_coef u_coef (
      .set (aa_set_s1),
      .coef(aa_coef_s1)
  );

  // fold
  reg aa_vld_s2;
  reg [MCD_HDR_W-1:0] aa_hdr_s2;
  reg [PAIRS*2*PW-1:0] aa_pre_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aa_vld_s2 <= 1'b0;
      aa_hdr_s2 <= {MCD_HDR_W{1'b0}};
    end else begin
      aa_vld_s2 <= aa_vld_s1;
      aa_hdr_s2 <= aa_hdr_s1;
    end
  end

  genvar pair;
  genvar part;
  generate
    for (part = 0; part < 2; part = part + 1) begin : g_fold_part
      for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_fold
        if (pair == PAIRS - 1) begin : g_centre
          wire [SW-1:0] centre = aa_taps_s1[(pair*2+part)*SW+:SW];

          always @(posedge clk) begin
            aa_pre_s2[(pair*2+part)*PW+:PW] <= {centre[SW-1], centre};
          end
        end else begin : g_pair
          wire [SW-1:0] outer = aa_taps_s1[(pair*2+part)*SW+:SW];
          wire [SW-1:0] inner = aa_taps_s1[((TAPS-1-pair)*2+part)*SW+:SW];

          always @(posedge clk) begin
            aa_pre_s2[(pair*2+part)*PW+:PW] <= {outer[SW-1], outer} + {inner[SW-1], inner};
          end
        end
      end
    end
  endgenerate

  // multiply, each pair only as wide as its largest coefficient
  reg aa_vld_s3;
  reg [MCD_HDR_W-1:0] aa_hdr_s3;
  wire [PAIRS*W-1:0] aa_prod_i_s3;
  wire [PAIRS*W-1:0] aa_prod_q_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aa_vld_s3 <= 1'b0;
      aa_hdr_s3 <= {MCD_HDR_W{1'b0}};
    end else begin
      aa_vld_s3 <= aa_vld_s2;
      aa_hdr_s3 <= aa_hdr_s2;
    end
  end

  generate
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_mul
      localparam integer CB = {28'd0, CHFLT_AA_COEF_BITS[pair*4+:4]};
      localparam integer MW = PW + CB;

      reg signed  [CB-1:0] coef_s2;
      // verilator lint_off UNUSEDSIGNAL
      reg signed  [MW-1:0] prod_i_s3;
      reg signed  [MW-1:0] prod_q_s3;
      // verilator lint_on UNUSEDSIGNAL

      wire signed [PW-1:0] pre_i = aa_pre_s2[(pair*2)*PW+:PW];
      wire signed [PW-1:0] pre_q = aa_pre_s2[(pair*2+1)*PW+:PW];

      always @(posedge clk) begin
        coef_s2   <= aa_coef_s1[pair*FW+:CB];
        prod_i_s3 <= pre_i * coef_s2;
        prod_q_s3 <= pre_q * coef_s2;
      end

      // the centre product of a full-scale sample stays below 2^30
      if (MW > W) begin : g_narrow
        assign aa_prod_i_s3[pair*W+:W] = prod_i_s3[W-1:0];
        assign aa_prod_q_s3[pair*W+:W] = prod_q_s3[W-1:0];
      end else begin : g_extend
        assign aa_prod_i_s3[pair*W+:W] = {{(W - MW) {prod_i_s3[MW-1]}}, prod_i_s3};
        assign aa_prod_q_s3[pair*W+:W] = {{(W - MW) {prod_q_s3[MW-1]}}, prod_q_s3};
      end
    end
  endgenerate

  // adder trees
  wire aa_vld_s4;
  wire [MCD_HDR_W-1:0] aa_hdr_s4;
  wire [W-1:0] aa_sum_i_s4;
  wire [W-1:0] aa_sum_q_s4;
  wire aa_unused_vld_s4;
  wire [0:0] aa_unused_tag_s4;

  mcd_chflt_tree #(
      .NUM     (PAIRS),
      .W       (W),
      .TAG_W   (MCD_HDR_W),
      .REG_LAST(0)
  ) u_tree_i (
      .clk(clk),
      .rst_n(rst_n),
      .in_vld(aa_vld_s3),
      .in_tag(aa_hdr_s3),
      .in_terms(aa_prod_i_s3),
      .out_vld(aa_vld_s4),
      .out_tag(aa_hdr_s4),
      .out_sum(aa_sum_i_s4)
  );

  mcd_chflt_tree #(
      .NUM     (PAIRS),
      .W       (W),
      .TAG_W   (1),
      .REG_LAST(0)
  ) u_tree_q (
      .clk(clk),
      .rst_n(rst_n),
      .in_vld(1'b0),
      .in_tag(1'b0),
      .in_terms(aa_prod_q_s3),
      .out_vld(aa_unused_vld_s4),
      .out_tag(aa_unused_tag_s4),
      .out_sum(aa_sum_q_s4)
  );

  // round and saturate
  wire [SW-1:0] aa_y_i_s4;
  wire [SW-1:0] aa_y_q_s4;

  mcd_chflt_round #(
      .W(W),
      .FRAC(CHFLT_AA_FRAC),
      .OUT_W(SW)
  ) u_round_i (
      .sum(aa_sum_i_s4),
      .y  (aa_y_i_s4)
  );

  mcd_chflt_round #(
      .W(W),
      .FRAC(CHFLT_AA_FRAC),
      .OUT_W(SW)
  ) u_round_q (
      .sum(aa_sum_q_s4),
      .y  (aa_y_q_s4)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aa_out_vld <= 1'b0;
      aa_out_hdr <= {MCD_HDR_W{1'b0}};
    end else begin
      aa_out_vld <= aa_vld_s4;
      aa_out_hdr <= aa_hdr_s4;
    end
  end

  always @(posedge clk) begin
    aa_out_i <= aa_y_i_s4;
    aa_out_q <= aa_y_q_s4;
  end

endmodule
