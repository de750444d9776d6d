module mcd_mf #(
    parameter integer NUM_CHANNELS = 8,
    parameter integer LANE = 0
) (
    clk,
    rst_n,
    tim_vld,
    tim_hdr,
    tim_i,
    tim_q,
    ctl_mf_load_vld,
    ctl_mf_load_ch,
    ctl_mf_load_rolloff,
    ctl_mf_load_lane,
    ctl_mf_fstep,
    ctl_mf_gdelay,
    ctl_hb,
    ctl_sps,
    car_est_vld,
    car_est_ch,
    car_est_rcnt,
    car_est_sym,
    car_est_freq,
    car_est_acq,
    mf_vld,
    mf_hdr,
    mf_i,
    mf_q
);

  `include "mcd_defs.vh"
  `include "mcd_mf_defs.vh"
  `include "mcd_mf_acq_coef.vh"

  input wire clk;
  input wire rst_n;

  input wire tim_vld;
  input wire [MCD_HDR_W-1:0] tim_hdr;
  input wire [MCD_SW-1:0] tim_i;
  input wire [MCD_SW-1:0] tim_q;

  input wire ctl_mf_load_vld;
  // channel bits above the build's channel count are not used
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [MCD_CH_W-1:0] ctl_mf_load_ch;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [MCD_ROLLOFF_W-1:0] ctl_mf_load_rolloff;
  input wire [MCD_LANE_W-1:0] ctl_mf_load_lane;

  input wire [NUM_CHANNELS*MCD_CFREQ_W-1:0] ctl_mf_fstep;
  input wire [NUM_CHANNELS*MCD_GDELAY_W-1:0] ctl_mf_gdelay;
  input wire [NUM_CHANNELS*MCD_HB_W-1:0] ctl_hb;
  // only the integer part and the top fraction bits of SPS select a design
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [NUM_CHANNELS*MCD_SPS_W-1:0] ctl_sps;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire car_est_vld;
  input wire [MCD_CH_W-1:0] car_est_ch;
  input wire [MCD_RCNT_W-1:0] car_est_rcnt;
  input wire [MCD_FB_SYM_W-1:0] car_est_sym;
  input wire [MCD_CFREQ_W-1:0] car_est_freq;
  input wire car_est_acq;

  output reg mf_vld;
  output reg [MCD_HDR_W-1:0] mf_hdr;
  output reg [MCD_SW-1:0] mf_i;
  output reg [MCD_SW-1:0] mf_q;

  localparam integer N = NUM_CHANNELS;
  localparam integer AW = (N > 1) ? $clog2(N) : 1;
  localparam integer SW = MCD_SW;
  localparam integer PW = SW + 1;
  localparam integer CW = MF_COEF_W;
  localparam integer W = MF_ACC_W;
  localparam integer TAPS = MF_TAPS;
  localparam integer PAIRS = MF_PAIRS;
  localparam integer TERMS = PAIRS + 1;
  localparam integer LINE_W = (TAPS - 1) * 2 * SW;
  localparam integer COEF_W = PAIRS * CW;

  // the banks keep each tap in the width its designs need
  function integer field_base(input integer pair);
    integer index;
    begin
      field_base = 0;
      for (index = 0; index < pair; index = index + 1) begin
        field_base = field_base + {28'd0, MF_COEF_BITS[index*4+:4]};
      end
    end
  endfunction

  localparam integer BANK_W = field_base(PAIRS);
  localparam integer WORD_W = BANK_W + 1;
  localparam integer QW = W - MF_FRAC;
  localparam [MCD_LANE_W-1:0] LANE_ID = LANE[MCD_LANE_W-1:0];
  localparam [W-1:0] HALF = 1 << (MF_FRAC - 1);
  localparam [MCD_ROLLOFF_W-1:0] ACQ_BELOW = MF_ACQ_BELOW[MCD_ROLLOFF_W-1:0];
  localparam [MCD_ROLLOFF_W-1:0] ROLLOFF_MIN = MCD_ROLLOFF_MIN[MCD_ROLLOFF_W-1:0];
  localparam integer BIN_W = MF_DROOP_BIN_W;
  localparam integer SPS_INT_LSB = MCD_SPS_W - 3;
  localparam integer SPS_BIN_LSB = SPS_INT_LSB - BIN_W;

  // coarse derotator
  wire mf_vld_s5;
  wire [MCD_HDR_W-1:0] mf_hdr_s5;
  wire mf_acq_s5;
  wire [SW-1:0] mf_crot_i_s6;
  wire [SW-1:0] mf_crot_q_s6;

  mcd_mf_crot #(
      .NUM_CHANNELS(N)
  ) u_crot (
      .clk(clk),
      .rst_n(rst_n),
      .in_vld(tim_vld),
      .in_hdr(tim_hdr),
      .in_i(tim_i),
      .in_q(tim_q),
      .ctl_mf_fstep(ctl_mf_fstep),
      .ctl_mf_gdelay(ctl_mf_gdelay),
      .car_est_vld(car_est_vld),
      .car_est_ch(car_est_ch),
      .car_est_rcnt(car_est_rcnt),
      .car_est_sym(car_est_sym),
      .car_est_freq(car_est_freq),
      .car_est_acq(car_est_acq),
      .out_vld_s5(mf_vld_s5),
      .out_hdr_s5(mf_hdr_s5),
      .out_acq_s5(mf_acq_s5),
      .out_i_s6(mf_crot_i_s6),
      .out_q_s6(mf_crot_q_s6)
  );

  // bank select, flipped by tok and kept through flushes
  reg [N-1:0] mf_bank_q;

  wire [AW-1:0] mf_ch_s5 = mf_hdr_s5[MCD_HDR_CH_LSB+:AW];
  wire mf_tok_s5 = mf_hdr_s5[MCD_HDR_TOK];
  wire mf_bank_s5 = mf_bank_q[mf_ch_s5] ^ mf_tok_s5;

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
    end else if (mf_vld_s5 && mf_tok_s5) begin
      mf_bank_q[mf_ch_s5] <= !mf_bank_q[mf_ch_s5];
    end
  end

  // droop flag and SPS bin, taken from the committed set by tok
  reg [N-1:0] mf_droop_q;
  reg [N*BIN_W-1:0] mf_bin_q;

  wire [MCD_HB_W-1:0] mf_ctl_hb_s5 = ctl_hb[mf_ch_s5*MCD_HB_W+:MCD_HB_W];
  wire [2:0] mf_ctl_sps_int_s5 = ctl_sps[mf_ch_s5*MCD_SPS_W+SPS_INT_LSB+:3];
  wire [BIN_W-1:0] mf_ctl_bin_s5 = ctl_sps[mf_ch_s5*MCD_SPS_W+SPS_BIN_LSB+:BIN_W];
  wire mf_ctl_droop_s5 = (mf_ctl_hb_s5 == {MCD_HB_W{1'b0}}) && (mf_ctl_sps_int_s5 == 3'd1);
  wire mf_droop_s5 = mf_tok_s5 ? mf_ctl_droop_s5 : mf_droop_q[mf_ch_s5];
  wire [BIN_W-1:0] mf_bin_s5 = mf_tok_s5 ? mf_ctl_bin_s5 : mf_bin_q[mf_ch_s5*BIN_W+:BIN_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_droop_q <= {N{1'b0}};
      mf_bin_q   <= {(N * BIN_W) {1'b0}};
    end else if (mf_vld_s5 && mf_tok_s5) begin
      mf_droop_q[mf_ch_s5] <= mf_ctl_droop_s5;
      mf_bin_q[mf_ch_s5*BIN_W+:BIN_W] <= mf_ctl_bin_s5;
    end
  end

  // the bits above each field are copies of its sign
  /* verilator lint_off UNUSEDSIGNAL */
  wire [COEF_W-1:0] mf_load_coef_l1;
  wire [COEF_W-1:0] mf_acq_coef = MF_ACQ_COEF;
  wire [MF_DROOP_BINS*COEF_W-1:0] mf_droop_table = MF_ACQ_DROOP_COEF;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BANK_W-1:0] mf_load_bank_l1;
  wire [BANK_W-1:0] mf_acq_bank;
  wire [MF_DROOP_BINS*BANK_W-1:0] mf_droop_banks;
  wire mf_load_wide_l1 = (mf_load_rolloff_l1 >= ROLLOFF_MIN) && (mf_load_rolloff_l1 < ACQ_BELOW);

  mcd_mf_coef_rom u_rom (
      .rolloff(mf_load_rolloff_l1),
      .coef(mf_load_coef_l1)
  );

  genvar pair;
  generate
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_pack
      localparam integer BITS = {28'd0, MF_COEF_BITS[pair*4+:4]};

      assign mf_load_bank_l1[field_base(pair)+:BITS] = mf_load_coef_l1[pair*CW+:BITS];
      assign mf_acq_bank[field_base(pair)+:BITS] = mf_acq_coef[pair*CW+:BITS];
    end
  endgenerate

  genvar bin;
  generate
    for (bin = 0; bin < MF_DROOP_BINS; bin = bin + 1) begin : g_droop
      for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_pack
        localparam integer BITS = {28'd0, MF_COEF_BITS[pair*4+:4]};

        assign mf_droop_banks[bin*BANK_W+field_base(
            pair
        )+:BITS] = mf_droop_table[bin*COEF_W+pair*CW+:BITS];
      end
    end
  endgenerate

  reg mf_load_vld_l2;
  reg [AW:0] mf_load_addr_l2;
  reg [WORD_W-1:0] mf_load_coef_l2;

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
    mf_load_coef_l2 <= {mf_load_wide_l1, mf_load_bank_l1};
  end

  // delay line context
  reg mf_vld_s6;
  reg [MCD_HDR_W-1:0] mf_hdr_s6;
  reg mf_bank_s6;
  reg mf_acq_s6;
  reg mf_droop_s6;
  reg [BIN_W-1:0] mf_bin_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_vld_s6   <= 1'b0;
      mf_hdr_s6   <= {MCD_HDR_W{1'b0}};
      mf_bank_s6  <= 1'b0;
      mf_acq_s6   <= 1'b0;
      mf_droop_s6 <= 1'b0;
      mf_bin_s6   <= {BIN_W{1'b0}};
    end else begin
      mf_vld_s6   <= mf_vld_s5;
      mf_hdr_s6   <= mf_hdr_s5;
      mf_bank_s6  <= mf_bank_s5;
      mf_acq_s6   <= mf_acq_s5;
      mf_droop_s6 <= mf_droop_s5;
      mf_bin_s6   <= mf_bin_s5;
    end
  end

  wire [AW-1:0] mf_ch_s6 = mf_hdr_s6[MCD_HDR_CH_LSB+:AW];
  wire mf_flush_s6 = mf_hdr_s6[MCD_HDR_FLUSH];
  wire [LINE_W-1:0] mf_line_s6;
  wire [TAPS*2*SW-1:0] mf_taps_s6 = {
    (mf_flush_s6 ? {LINE_W{1'b0}} : mf_line_s6), mf_crot_q_s6, mf_crot_i_s6
  };

  mcd_ram_1r1w #(
      .DW(LINE_W),
      .DEPTH(N)
  ) u_line (
      .clk(clk),
      .we(mf_vld_s6),
      .waddr(mf_ch_s6),
      .wdata(mf_taps_s6[LINE_W-1:0]),
      .re(mf_vld_s5),
      .raddr(mf_ch_s5),
      .rdata(mf_line_s6)
  );

  // coefficient banks, read beside the fold
  wire [WORD_W-1:0] mf_word_s7;

  mcd_ram_1r1w #(
      .DW(WORD_W),
      .DEPTH(2 << AW)
  ) u_coef (
      .clk(clk),
      .we(mf_load_vld_l2),
      .waddr(mf_load_addr_l2),
      .wdata(mf_load_coef_l2),
      .re(mf_vld_s6),
      .raddr({mf_bank_s6, mf_ch_s6}),
      .rdata(mf_word_s7)
  );

  // fold
  reg mf_vld_s7;
  reg [MCD_HDR_W-1:0] mf_hdr_s7;
  reg mf_acq_s7;
  reg mf_droop_s7;
  reg [BIN_W-1:0] mf_bin_s7;
  reg [PAIRS*2*PW-1:0] mf_pre_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_vld_s7   <= 1'b0;
      mf_hdr_s7   <= {MCD_HDR_W{1'b0}};
      mf_acq_s7   <= 1'b0;
      mf_droop_s7 <= 1'b0;
      mf_bin_s7   <= {BIN_W{1'b0}};
    end else begin
      mf_vld_s7   <= mf_vld_s6;
      mf_hdr_s7   <= mf_hdr_s6;
      mf_acq_s7   <= mf_acq_s6;
      mf_droop_s7 <= mf_droop_s6;
      mf_bin_s7   <= mf_bin_s6;
    end
  end

  // acquisition design in place of the bank
  wire [BANK_W-1:0] mf_droop_bank_s7 = mf_droop_banks[mf_bin_s7*BANK_W+:BANK_W];
  wire [BANK_W-1:0] mf_acq_design_s7 = mf_droop_s7 ? mf_droop_bank_s7 : mf_acq_bank;
  wire mf_use_acq_s7 = mf_acq_s7 && (mf_droop_s7 || mf_word_s7[BANK_W]);
  wire [BANK_W-1:0] mf_coef_s7 = mf_use_acq_s7 ? mf_acq_design_s7 : mf_word_s7[BANK_W-1:0];

  genvar part;
  generate
    for (part = 0; part < 2; part = part + 1) begin : g_fold_part
      for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_fold
        if (pair == PAIRS - 1) begin : g_centre
          wire [SW-1:0] centre = mf_taps_s6[(pair*2+part)*SW+:SW];

          always @(posedge clk) begin
            mf_pre_s7[(pair*2+part)*PW+:PW] <= {centre[SW-1], centre};
          end
        end else begin : g_pair
          wire [SW-1:0] outer = mf_taps_s6[(pair*2+part)*SW+:SW];
          wire [SW-1:0] inner = mf_taps_s6[((TAPS-1-pair)*2+part)*SW+:SW];

          always @(posedge clk) begin
            mf_pre_s7[(pair*2+part)*PW+:PW] <= {outer[SW-1], outer} + {inner[SW-1], inner};
          end
        end
      end
    end
  endgenerate

  // multiply, with the rounding constant as one more term
  reg mf_vld_s8;
  reg [MCD_HDR_W-1:0] mf_hdr_s8;
  reg [PAIRS*W-1:0] mf_prod_i_s8;
  reg [PAIRS*W-1:0] mf_prod_q_s8;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_vld_s8 <= 1'b0;
      mf_hdr_s8 <= {MCD_HDR_W{1'b0}};
    end else begin
      mf_vld_s8 <= mf_vld_s7;
      mf_hdr_s8 <= mf_hdr_s7;
    end
  end

  generate
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_mul
      localparam integer BITS = {28'd0, MF_COEF_BITS[pair*4+:4]};

      wire [W-1:0] prod_i;
      wire [W-1:0] prod_q;

      mcd_mul_booth #(
          .A_W  (PW),
          .B_W  (BITS),
          .OUT_W(W)
      ) u_mul_i (
          .a   (mf_pre_s7[(pair*2)*PW+:PW]),
          .b   (mf_coef_s7[field_base(pair)+:BITS]),
          .prod(prod_i)
      );

      mcd_mul_booth #(
          .A_W  (PW),
          .B_W  (BITS),
          .OUT_W(W)
      ) u_mul_q (
          .a   (mf_pre_s7[(pair*2+1)*PW+:PW]),
          .b   (mf_coef_s7[field_base(pair)+:BITS]),
          .prod(prod_q)
      );

      always @(posedge clk) begin
        mf_prod_i_s8[pair*W+:W] <= prod_i;
        mf_prod_q_s8[pair*W+:W] <= prod_q;
      end
    end
  endgenerate

  // adder trees, registered after levels 2 and 4
  reg mf_vld_s9;
  reg [MCD_HDR_W-1:0] mf_hdr_s9;
  reg mf_vld_s10;
  reg [MCD_HDR_W-1:0] mf_hdr_s10;
  // the fraction bits below the rounding point are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire [W-1:0] mf_sum_i_s10;
  wire [W-1:0] mf_sum_q_s10;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_vld_s9  <= 1'b0;
      mf_hdr_s9  <= {MCD_HDR_W{1'b0}};
      mf_vld_s10 <= 1'b0;
      mf_hdr_s10 <= {MCD_HDR_W{1'b0}};
    end else begin
      mf_vld_s9  <= mf_vld_s8;
      mf_hdr_s9  <= mf_hdr_s8;
      mf_vld_s10 <= mf_vld_s9;
      mf_hdr_s10 <= mf_hdr_s9;
    end
  end

  mcd_mf_tree #(
      .NUM(TERMS),
      .W  (W)
  ) u_tree_i (
      .clk(clk),
      .in_terms({HALF, mf_prod_i_s8}),
      .out_sum(mf_sum_i_s10)
  );

  mcd_mf_tree #(
      .NUM(TERMS),
      .W  (W)
  ) u_tree_q (
      .clk(clk),
      .in_terms({HALF, mf_prod_q_s8}),
      .out_sum(mf_sum_q_s10)
  );

  // shift and saturate
  wire [QW-1:0] mf_shift_i_s10 = mf_sum_i_s10[W-1:MF_FRAC];
  wire [QW-1:0] mf_shift_q_s10 = mf_sum_q_s10[W-1:MF_FRAC];
  wire mf_fits_i_s10 = (mf_shift_i_s10[QW-1:SW-1] == {(QW - SW + 1) {mf_shift_i_s10[QW-1]}});
  wire mf_fits_q_s10 = (mf_shift_q_s10[QW-1:SW-1] == {(QW - SW + 1) {mf_shift_q_s10[QW-1]}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_vld <= 1'b0;
      mf_hdr <= {MCD_HDR_W{1'b0}};
    end else begin
      mf_vld <= mf_vld_s10;
      mf_hdr <= mf_hdr_s10;
    end
  end

  always @(posedge clk) begin
    mf_i <= mf_fits_i_s10 ? mf_shift_i_s10[SW-1:0] :
        {mf_shift_i_s10[QW-1], {(SW - 1) {!mf_shift_i_s10[QW-1]}}};
    mf_q <= mf_fits_q_s10 ? mf_shift_q_s10[SW-1:0] :
        {mf_shift_q_s10[QW-1], {(SW - 1) {!mf_shift_q_s10[QW-1]}}};
  end

endmodule
