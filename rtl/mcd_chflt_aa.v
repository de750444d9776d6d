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

  // signed width of every product, for the adder tree
  function [PAIRS*8-1:0] product_widths(input integer pairs);
    integer index;
    // only the low byte of the width is stored
    // verilator lint_off UNUSEDSIGNAL
    integer width;
    // verilator lint_on UNUSEDSIGNAL
    begin
      product_widths = {(PAIRS * 8) {1'b0}};
      for (index = 0; index < pairs; index = index + 1) begin
        width = PW + {28'd0, CHFLT_AA_COEF_BITS[index*4+:4]};
        product_widths[index*8+:8] = width[7:0];
      end
    end
  endfunction

  localparam [PAIRS*8-1:0] TERM_W = product_widths(PAIRS);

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

  // fold
  reg aa_vld_s2;
  reg [MCD_HDR_W-1:0] aa_hdr_s2;
  reg [CHFLT_SET_W-1:0] aa_set_s2;
  reg [PAIRS*2*PW-1:0] aa_pre_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aa_vld_s2 <= 1'b0;
      aa_hdr_s2 <= {MCD_HDR_W{1'b0}};
      aa_set_s2 <= {CHFLT_SET_W{1'b0}};
    end else begin
      aa_vld_s2 <= aa_vld_s1;
      aa_hdr_s2 <= aa_hdr_s1;
      aa_set_s2 <= aa_set_s1;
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

  // coefficient set, decoded beside the multipliers
  // verilator lint_off UNUSEDSIGNAL
  wire [PAIRS*FW-1:0] aa_coef_s2;
  // verilator lint_on UNUSEDSIGNAL

  mcd_chflt_aa_coef u_coef (
      .set (aa_set_s2),
      .coef(aa_coef_s2)
  );

  // multiply, each pair only as wide as its largest coefficient; the booth
  // controls depend on the set alone and reduce to a few gates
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
      localparam integer MW = (PW + CB > W) ? W : PW + CB;

      wire [MW-1:0] prod_i_s2;
      wire [MW-1:0] prod_q_s2;
      reg  [MW-1:0] prod_i_s3;
      reg  [MW-1:0] prod_q_s3;

      mcd_mul_booth #(
          .A_W  (PW),
          .B_W  (CB),
          .OUT_W(MW)
      ) u_mul_i (
          .a   (aa_pre_s2[(pair*2)*PW+:PW]),
          .b   (aa_coef_s2[pair*FW+:CB]),
          .prod(prod_i_s2)
      );

      mcd_mul_booth #(
          .A_W  (PW),
          .B_W  (CB),
          .OUT_W(MW)
      ) u_mul_q (
          .a   (aa_pre_s2[(pair*2+1)*PW+:PW]),
          .b   (aa_coef_s2[pair*FW+:CB]),
          .prod(prod_q_s2)
      );

      always @(posedge clk) begin
        prod_i_s3 <= prod_i_s2;
        prod_q_s3 <= prod_q_s2;
      end

      // the centre product of a full-scale sample stays below 2^30
      if (MW < W) begin : g_extend
        assign aa_prod_i_s3[pair*W+:W] = {{(W - MW) {prod_i_s3[MW-1]}}, prod_i_s3};
        assign aa_prod_q_s3[pair*W+:W] = {{(W - MW) {prod_q_s3[MW-1]}}, prod_q_s3};
      end else begin : g_full
        assign aa_prod_i_s3[pair*W+:W] = prod_i_s3;
        assign aa_prod_q_s3[pair*W+:W] = prod_q_s3;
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
      .REG_LAST(0),
      .TERM_W  (TERM_W)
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
      .REG_LAST(0),
      .TERM_W  (TERM_W)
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
