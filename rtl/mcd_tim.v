module mcd_tim #(
    parameter integer NUM_CHANNELS = 8,
    parameter integer LANE = 0
) (
    clk,
    rst_n,
    chflt_vld,
    chflt_hdr,
    chflt_i,
    chflt_q,
    ctl_sps,
    ctl_loop,
    ctl_mod,
    ctl_mf_load_vld,
    ctl_mf_load_ch,
    ctl_mf_load_rolloff,
    ctl_mf_load_lane,
    tim_vld,
    tim_hdr,
    tim_i,
    tim_q
);

  `include "mcd_defs.vh"
  `include "mcd_regs.vh"
  `include "mcd_tim_defs.vh"

  input wire clk;
  input wire rst_n;

  // channel-filtered items
  input wire chflt_vld;
  input wire [MCD_HDR_W-1:0] chflt_hdr;
  input wire [MCD_SW-1:0] chflt_i;
  input wire [MCD_SW-1:0] chflt_q;

  // committed configuration
  input wire [NUM_CHANNELS*MCD_SPS_W-1:0] ctl_sps;
  input wire [NUM_CHANNELS*MCD_REG_W-1:0] ctl_loop;
  input wire [NUM_CHANNELS*MCD_MOD_W-1:0] ctl_mod;

  // matched-filter bank loads, of which only the roll-off class is kept
  input wire ctl_mf_load_vld;
  // channel bits above the build's channel count are not used
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [MCD_CH_W-1:0] ctl_mf_load_ch;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [MCD_ROLLOFF_W-1:0] ctl_mf_load_rolloff;
  input wire [MCD_LANE_W-1:0] ctl_mf_load_lane;

  // items at two samples per symbol
  output reg tim_vld;
  output reg [MCD_HDR_W-1:0] tim_hdr;
  output wire [MCD_SW-1:0] tim_i;
  output wire [MCD_SW-1:0] tim_q;

  localparam integer N = NUM_CHANNELS;
  localparam integer AW = (N > 1) ? $clog2(N) : 1;
  localparam integer HW = MCD_HDR_W;
  localparam integer EW = MCD_EPOCH_W;
  localparam integer PW = MCD_TIM_POS_W;
  localparam integer SW = MCD_TIM_STEP_W;
  localparam integer TW = MCD_TIM_TAG_W;
  localparam integer CW = MCD_TIM_CODE_W;
  localparam integer XW = MCD_SW;

  // context words
  localparam integer POS_DW = PW + 2;
  localparam integer POS_OWED = PW;
  localparam integer POS_NEXT_ON = PW + 1;
  localparam integer LINE_DW = 6 * XW;
  localparam integer STEP_DW = SW;
  localparam integer DW = MCD_TIM_D_W;
  localparam integer HIST_W = 3 * XW;
  localparam integer EDGE_DW = 2 * HIST_W + 2 * DW;
  localparam integer MID_DW = 2 * HIST_W + 2 * DW;

  localparam signed [PW-1:0] POS_ONE = 1 <<< MCD_TIM_POS_FRAC;
  localparam [MCD_LANE_W-1:0] LANE_ID = LANE[MCD_LANE_W-1:0];
  localparam [MCD_ROLLOFF_W-1:0] NARROW_BELOW = MCD_TIM_NARROW_BELOW[MCD_ROLLOFF_W-1:0];
  localparam integer TRK_OFF = MCD_LOOP_TIM_TRK_LSB - MCD_LOOP_TIM_ACQ_LSB;

  integer k;
  integer j;

  // cycle 0, context reads
  wire [AW-1:0] tim_ch_s0 = chflt_hdr[MCD_HDR_CH_LSB+:AW];

  wire [POS_DW-1:0] tim_pos_rdata;
  wire [LINE_DW-1:0] tim_line_rdata;
  wire [STEP_DW-1:0] tim_step_rdata;
  wire [EDGE_DW-1:0] tim_edge_rdata;
  wire [MID_DW-1:0] tim_mid_rdata;

  reg tim_pos_we;
  reg [AW-1:0] tim_pos_waddr;
  reg [POS_DW-1:0] tim_pos_wdata;
  wire [LINE_DW-1:0] tim_line_wdata;
  wire tim_step_we;
  wire [AW-1:0] tim_step_waddr;
  wire [STEP_DW-1:0] tim_step_wdata;
  wire [TW-1:0] tim_step_tag_w;

  // cycle 1 item
  reg tim_vld_s1;
  reg [HW-1:0] tim_hdr_s1;
  reg [XW-1:0] tim_i_s1;
  reg [XW-1:0] tim_q_s1;
  reg tim_step_byp_s1;
  reg [STEP_DW-1:0] tim_step_bypd_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tim_vld_s1 <= 1'b0;
      tim_hdr_s1 <= {HW{1'b0}};
      tim_step_byp_s1 <= 1'b0;
    end else begin
      tim_vld_s1 <= chflt_vld;
      tim_hdr_s1 <= chflt_hdr;
      tim_step_byp_s1 <= tim_step_we && (tim_step_waddr == tim_ch_s0);
    end
  end

  always @(posedge clk) begin
    tim_i_s1 <= chflt_i;
    tim_q_s1 <= chflt_q;
    tim_step_bypd_s1 <= tim_step_wdata;
  end

  // per-channel active set and epochs
  reg [MCD_SPS_W-1:0] tim_sps_act[0:N-1];
  reg [CW-1:0] tim_acq_act[0:N-1];
  reg [CW-1:0] tim_trk_act[0:N-1];
  reg [EW-1:0] tim_epoch_in[0:N-1];
  reg [EW-1:0] tim_epoch_out[0:N-1];
  reg [N-1:0] tim_pend_tok;
  reg [N-1:0] tim_narrow_pend;
  reg [N-1:0] tim_narrow_act;

  // The step tags are registers with a reset, not context words, so that the
  // first flush of a channel never computes its tag from an unwritten word.
  reg [TW-1:0] tim_ctx_tag[0:N-1];
  reg [TW-1:0] tim_step_tag[0:N-1];

  wire [AW-1:0] tim_ch_s1 = tim_hdr_s1[MCD_HDR_CH_LSB+:AW];
  wire tim_tok_s1 = tim_vld_s1 && tim_hdr_s1[MCD_HDR_TOK];
  wire tim_flush_s1 = tim_vld_s1 && tim_hdr_s1[MCD_HDR_FLUSH];
  wire [EW-1:0] tim_item_epoch_s1 = tim_hdr_s1[MCD_HDR_EPOCH_LSB+:EW];

  wire [MCD_SPS_W-1:0] tim_ctl_sps_s1 = ctl_sps[tim_ch_s1*MCD_SPS_W+:MCD_SPS_W];
  wire [2*CW-1:0] tim_ctl_loop_s1 = ctl_loop[tim_ch_s1*32+MCD_LOOP_TIM_ACQ_LSB+:2*CW];

  wire [MCD_SPS_W-1:0] tim_sps_s1 = tim_tok_s1 ? tim_ctl_sps_s1 : tim_sps_act[tim_ch_s1];
  wire [CW-1:0] tim_acq_s1 = tim_tok_s1 ? tim_ctl_loop_s1[0+:CW] : tim_acq_act[tim_ch_s1];
  wire [CW-1:0] tim_trk_s1 = tim_tok_s1 ? tim_ctl_loop_s1[TRK_OFF+:CW] : tim_trk_act[tim_ch_s1];
  wire [MCD_MOD_W-1:0] tim_ctl_mod_s1 = ctl_mod[tim_ch_s1*MCD_MOD_W+:MCD_MOD_W];
  wire tim_narrow_new_s1 = tim_narrow_pend[tim_ch_s1] && (tim_ctl_mod_s1 == MCD_MOD_8PSK);
  wire tim_narrow_s1 = tim_tok_s1 ? tim_narrow_new_s1 : tim_narrow_act[tim_ch_s1];

  // roll-off class of the next token, from the load of the channel's commit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tim_narrow_pend <= {N{1'b0}};
    end else if (ctl_mf_load_vld && (ctl_mf_load_lane == LANE_ID)) begin
      tim_narrow_pend[ctl_mf_load_ch[AW-1:0]] <= (ctl_mf_load_rolloff < NARROW_BELOW);
    end
  end

  // nominal step
  // sps stays below 2^19, so the top bit is zero
  // verilator lint_off UNUSEDSIGNAL
  wire [SW:0] tim_nom24_full_s1 = {tim_sps_s1, {MCD_TIM_NOM24_SHIFT{1'b0}}};
  // verilator lint_on UNUSEDSIGNAL
  wire [SW-1:0] tim_nom24_s1 = tim_nom24_full_s1[SW-1:0];

  // position update
  // A mid strobe can leave before the step of its symbol has landed. The step is
  // then owed, and the first item that sees it adds it ahead of the strobe test.
  wire [SW-1:0] tim_step_s1 = tim_step_byp_s1 ? tim_step_bypd_s1 : tim_step_rdata;
  wire [TW-1:0] tim_ltag_s1 = tim_step_tag[tim_ch_s1];

  wire signed [PW-1:0] tim_pos_s1 = tim_pos_rdata[PW-1:0];
  wire tim_owed_s1 = tim_pos_rdata[POS_OWED];
  wire [TW-1:0] tim_tag_s1 = tim_ctx_tag[tim_ch_s1];
  wire tim_next_on_s1 = tim_pos_rdata[POS_NEXT_ON];

  wire tim_avail_s1 = (tim_ltag_s1 == tim_tag_s1 + 1'b1);
  wire tim_apply_s1 = tim_owed_s1 && tim_avail_s1;
  wire tim_hold_s1 = tim_owed_s1 && !tim_avail_s1;
  wire signed [PW-1:0] tim_step_sx_s1 = {{(PW - SW) {1'b0}}, tim_step_s1};
  // the three possible positions are formed in parallel, so the cycle holds
  // one addition ahead of the strobe test
  wire signed [PW-1:0] tim_base_s1 = tim_pos_s1 - POS_ONE;
  wire signed [PW-1:0] tim_base_one_s1 = tim_base_s1 + tim_step_sx_s1;
  wire signed [PW-1:0] tim_base_two_s1 = tim_base_s1 + (tim_step_sx_s1 <<< 1);
  wire signed [PW-1:0] tim_rel_s1 = tim_apply_s1 ? tim_base_one_s1 : tim_base_s1;
  wire tim_in_unit_s1 = (tim_rel_s1[PW-1:MCD_TIM_POS_FRAC] == 0);

  wire tim_emit_s1 = tim_vld_s1 && (tim_flush_s1 || (!tim_hold_s1 && tim_in_unit_s1));
  wire tim_ontime_s1 = tim_flush_s1 || tim_next_on_s1;
  wire tim_add_step_s1 = tim_emit_s1 && (tim_ontime_s1 || tim_avail_s1);
  wire tim_consume_s1 = tim_apply_s1 || (tim_emit_s1 && !tim_ontime_s1 && tim_avail_s1);
  wire [MCD_TIM_MU_W-1:0] tim_mu_s1 = tim_flush_s1 ? {MCD_TIM_MU_W{1'b0}} :
      tim_rel_s1[MCD_TIM_POS_FRAC-1-:MCD_TIM_MU_W];

  reg signed [PW-1:0] tim_pos_new_s1;
  reg [TW-1:0] tim_tag_new_s1;
  reg tim_owed_new_s1;
  reg tim_next_on_new_s1;

  always @(*) begin
    if (tim_flush_s1) begin
      tim_pos_new_s1 = {{(PW - SW) {1'b0}}, tim_nom24_s1};
      // two ahead, so a step still in flight from before the flush is never new
      tim_tag_new_s1 = tim_ltag_s1 + 2'd2;
      tim_owed_new_s1 = 1'b0;
      tim_next_on_new_s1 = 1'b0;
    end else begin
      tim_pos_new_s1 = !tim_add_step_s1 ? tim_rel_s1 :
          tim_apply_s1 ? tim_base_two_s1 : tim_base_one_s1;
      tim_tag_new_s1 = tim_consume_s1 ? tim_ltag_s1 : tim_tag_s1;
      tim_owed_new_s1 = tim_emit_s1 ? (!tim_ontime_s1 && !tim_avail_s1) : tim_hold_s1;
      tim_next_on_new_s1 = tim_emit_s1 ? !tim_ontime_s1 : tim_next_on_s1;
    end
  end

  always @(*) begin
    tim_pos_we = tim_vld_s1;
    tim_pos_waddr = tim_ch_s1;
    tim_pos_wdata = {tim_next_on_new_s1, tim_owed_new_s1, tim_pos_new_s1};
  end

  // delay line, cleared by a flush
  wire [XW-1:0] tim_x0i_s1 = tim_flush_s1 ? {XW{1'b0}} : tim_line_rdata[0*XW+:XW];
  wire [XW-1:0] tim_x0q_s1 = tim_flush_s1 ? {XW{1'b0}} : tim_line_rdata[1*XW+:XW];
  wire [XW-1:0] tim_x1i_s1 = tim_flush_s1 ? {XW{1'b0}} : tim_line_rdata[2*XW+:XW];
  wire [XW-1:0] tim_x1q_s1 = tim_flush_s1 ? {XW{1'b0}} : tim_line_rdata[3*XW+:XW];
  wire [XW-1:0] tim_x2i_s1 = tim_flush_s1 ? {XW{1'b0}} : tim_line_rdata[4*XW+:XW];
  wire [XW-1:0] tim_x2q_s1 = tim_flush_s1 ? {XW{1'b0}} : tim_line_rdata[5*XW+:XW];

  assign tim_line_wdata = {tim_q_s1, tim_i_s1, tim_x2q_s1, tim_x2i_s1, tim_x1q_s1, tim_x1i_s1};

  // output header and epochs
  wire tim_pend_s1 = tim_pend_tok[tim_ch_s1];
  wire [EW-1:0] tim_epoch_in_s1 = tim_tok_s1 ? tim_item_epoch_s1 : tim_epoch_in[tim_ch_s1];
  wire tim_out_tok_s1 = tim_flush_s1 ? (tim_tok_s1 || tim_pend_s1) :
      (tim_emit_s1 && tim_ontime_s1 && (tim_pend_s1 || tim_tok_s1));
  wire [EW-1:0] tim_out_epoch_s1 = tim_flush_s1 ? tim_item_epoch_s1 :
      tim_out_tok_s1 ? tim_epoch_in_s1 : tim_epoch_out[tim_ch_s1];

  reg [HW-1:0] tim_out_hdr_s1;

  always @(*) begin
    tim_out_hdr_s1 = {HW{1'b0}};
    tim_out_hdr_s1[MCD_HDR_TOK] = tim_out_tok_s1;
    tim_out_hdr_s1[MCD_HDR_FLUSH] = tim_flush_s1;
    tim_out_hdr_s1[MCD_HDR_RESTART] = tim_flush_s1 && tim_hdr_s1[MCD_HDR_RESTART];
    tim_out_hdr_s1[MCD_HDR_ONTIME] = tim_ontime_s1;
    tim_out_hdr_s1[MCD_HDR_EPOCH_LSB+:EW] = tim_out_epoch_s1;
    tim_out_hdr_s1[MCD_HDR_CH_LSB+:MCD_CH_W] = tim_hdr_s1[MCD_HDR_CH_LSB+:MCD_CH_W];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < N; k = k + 1) begin
        tim_sps_act[k]   <= {MCD_SPS_W{1'b0}};
        tim_acq_act[k]   <= {CW{1'b0}};
        tim_trk_act[k]   <= {CW{1'b0}};
        tim_epoch_in[k]  <= {EW{1'b0}};
        tim_epoch_out[k] <= {EW{1'b0}};
        tim_ctx_tag[k]   <= {TW{1'b0}};
      end
      tim_pend_tok   <= {N{1'b0}};
      tim_narrow_act <= {N{1'b0}};
    end else if (tim_vld_s1) begin
      tim_ctx_tag[tim_ch_s1] <= tim_tag_new_s1;
      if (tim_tok_s1) begin
        tim_sps_act[tim_ch_s1] <= tim_ctl_sps_s1;
        tim_acq_act[tim_ch_s1] <= tim_acq_s1;
        tim_trk_act[tim_ch_s1] <= tim_trk_s1;
        tim_narrow_act[tim_ch_s1] <= tim_narrow_s1;
        tim_epoch_in[tim_ch_s1] <= tim_item_epoch_s1;
      end
      if (tim_emit_s1 && (tim_flush_s1 || tim_out_tok_s1)) begin
        tim_epoch_out[tim_ch_s1] <= tim_out_epoch_s1;
      end
      tim_pend_tok[tim_ch_s1] <= !tim_flush_s1 && (tim_pend_s1 || tim_tok_s1) &&
          !(tim_emit_s1 && tim_ontime_s1);
    end
  end

  // cycle 2
  reg tim_emit_s2;
  reg tim_ontime_s2;
  reg tim_flush_s2;
  reg [AW-1:0] tim_ch_s2;
  reg [HW-1:0] tim_out_hdr_s2;
  reg [MCD_TIM_MU_W-1:0] tim_mu_s2;
  reg [TW-1:0] tim_tag_w_s2;
  reg [MCD_SPS_W-1:0] tim_sps_s2;
  reg [CW-1:0] tim_acq_s2;
  reg [CW-1:0] tim_trk_s2;
  reg tim_narrow_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tim_emit_s2   <= 1'b0;
      tim_ontime_s2 <= 1'b0;
      tim_flush_s2  <= 1'b0;
    end else begin
      tim_emit_s2   <= tim_emit_s1;
      tim_ontime_s2 <= tim_emit_s1 && tim_ontime_s1;
      tim_flush_s2  <= tim_flush_s1;
    end
  end

  always @(posedge clk) begin
    tim_ch_s2 <= tim_ch_s1;
    tim_out_hdr_s2 <= tim_out_hdr_s1;
    tim_mu_s2 <= tim_mu_s1;
    tim_tag_w_s2 <= tim_tag_new_s1 + 1'b1;
    tim_sps_s2 <= tim_sps_s1;
    tim_acq_s2 <= tim_acq_s1;
    tim_trk_s2 <= tim_trk_s1;
    tim_narrow_s2 <= tim_narrow_s1;
  end

  // mu2 and mu3 keep the upper half of the product
  // verilator lint_off UNUSEDSIGNAL
  wire [2*MCD_TIM_MU_W-1:0] tim_mu_sq_s2;
  // verilator lint_on UNUSEDSIGNAL

  mcd_mul_booth #(
      .A_W  (MCD_TIM_MU_W + 1),
      .B_W  (MCD_TIM_MU_W + 1),
      .OUT_W(2 * MCD_TIM_MU_W)
  ) u_mu_sq (
      .a   ({1'b0, tim_mu_s2}),
      .b   ({1'b0, tim_mu_s2}),
      .prod(tim_mu_sq_s2)
  );

  // cycle 3
  reg tim_emit_s3;
  reg tim_ontime_s3;
  reg tim_flush_s3;
  reg [AW-1:0] tim_ch_s3;
  reg [HW-1:0] tim_out_hdr_s3;
  reg [MCD_TIM_MU_W-1:0] tim_mu_s3;
  reg [MCD_TIM_MU_W-1:0] tim_mu2_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tim_emit_s3   <= 1'b0;
      tim_ontime_s3 <= 1'b0;
      tim_flush_s3  <= 1'b0;
    end else begin
      tim_emit_s3   <= tim_emit_s2;
      tim_ontime_s3 <= tim_ontime_s2;
      tim_flush_s3  <= tim_flush_s2;
    end
  end

  always @(posedge clk) begin
    tim_ch_s3 <= tim_ch_s2;
    tim_out_hdr_s3 <= tim_out_hdr_s2;
    tim_mu_s3 <= tim_mu_s2;
    tim_mu2_s3 <= tim_mu_sq_s2[2*MCD_TIM_MU_W-1:MCD_TIM_MU_W];
  end

  // verilator lint_off UNUSEDSIGNAL
  wire [2*MCD_TIM_MU_W-1:0] tim_mu_cube_s3;
  // verilator lint_on UNUSEDSIGNAL

  mcd_mul_booth #(
      .A_W  (MCD_TIM_MU_W + 1),
      .B_W  (MCD_TIM_MU_W + 1),
      .OUT_W(2 * MCD_TIM_MU_W)
  ) u_mu_cube (
      .a   ({1'b0, tim_mu2_s3}),
      .b   ({1'b0, tim_mu_s3}),
      .prod(tim_mu_cube_s3)
  );

  // cycle 4
  reg tim_emit_s4;
  reg tim_ontime_s4;
  reg tim_flush_s4;
  reg tim_mid_byp_s4;
  reg [MID_DW-1:0] tim_mid_bypd_s4;
  reg [AW-1:0] tim_ch_s5;
  wire tim_mid_we_s5;
  wire [MID_DW-1:0] tim_mid_wdata_s5;
  reg [AW-1:0] tim_ch_s4;
  reg [HW-1:0] tim_out_hdr_s4;
  reg [MCD_TIM_MU_W-1:0] tim_mu3_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tim_emit_s4    <= 1'b0;
      tim_ontime_s4  <= 1'b0;
      tim_flush_s4   <= 1'b0;
      tim_mid_byp_s4 <= 1'b0;
    end else begin
      tim_emit_s4    <= tim_emit_s3;
      tim_ontime_s4  <= tim_ontime_s3;
      tim_flush_s4   <= tim_flush_s3;
      tim_mid_byp_s4 <= tim_mid_we_s5 && (tim_ch_s5 == tim_ch_s3);
    end
  end

  always @(posedge clk) begin
    tim_ch_s4 <= tim_ch_s3;
    tim_out_hdr_s4 <= tim_out_hdr_s3;
    tim_mu3_s4 <= tim_mu_cube_s3[2*MCD_TIM_MU_W-1:MCD_TIM_MU_W];
    tim_mid_bypd_s4 <= tim_mid_wdata_s5;
  end

  // stored values of the band-edge difference, all zero for a flushing strobe
  wire [EDGE_DW-1:0] tim_edge_s4 = tim_flush_s4 ? {EDGE_DW{1'b0}} : tim_edge_rdata;
  wire [MID_DW-1:0] tim_mid_s4 = tim_flush_s4 ? {MID_DW{1'b0}} :
      tim_mid_byp_s4 ? tim_mid_bypd_s4 : tim_mid_rdata;

  // each context keeps the last three strobes of its kind, newest first, per rail
  wire [HIST_W-1:0] tim_oh_i_s4 = tim_edge_s4[0+:HIST_W];
  wire [HIST_W-1:0] tim_oh_q_s4 = tim_edge_s4[HIST_W+:HIST_W];
  wire [DW-1:0] tim_ed_i_s4 = tim_edge_s4[2*HIST_W+:DW];
  wire [DW-1:0] tim_ed_q_s4 = tim_edge_s4[2*HIST_W+DW+:DW];
  wire [HIST_W-1:0] tim_mh_i_s4 = tim_mid_s4[0+:HIST_W];
  wire [HIST_W-1:0] tim_mh_q_s4 = tim_mid_s4[HIST_W+:HIST_W];

  // mid edge value 2 m1 - 2 m2 + m3
  wire signed [DW-1:0] tim_m1_i_s4 = {{(DW - XW) {tim_mh_i_s4[XW-1]}}, tim_mh_i_s4[0+:XW]};
  wire signed [DW-1:0] tim_m2_i_s4 = {{(DW - XW) {tim_mh_i_s4[2*XW-1]}}, tim_mh_i_s4[XW+:XW]};
  wire signed [DW-1:0] tim_m3_i_s4 = {{(DW - XW) {tim_mh_i_s4[3*XW-1]}}, tim_mh_i_s4[2*XW+:XW]};
  wire signed [DW-1:0] tim_m1_q_s4 = {{(DW - XW) {tim_mh_q_s4[XW-1]}}, tim_mh_q_s4[0+:XW]};
  wire signed [DW-1:0] tim_m2_q_s4 = {{(DW - XW) {tim_mh_q_s4[2*XW-1]}}, tim_mh_q_s4[XW+:XW]};
  wire signed [DW-1:0] tim_m3_q_s4 = {{(DW - XW) {tim_mh_q_s4[3*XW-1]}}, tim_mh_q_s4[2*XW+:XW]};
  wire signed [DW-1:0] tim_me_i_s4 = (tim_m1_i_s4 <<< 1) - (tim_m2_i_s4 <<< 1) + tim_m3_i_s4;
  wire signed [DW-1:0] tim_me_q_s4 = (tim_m1_q_s4 <<< 1) - (tim_m2_q_s4 <<< 1) + tim_m3_q_s4;

  wire [DW-1:0] tim_p_i_s4 = tim_ontime_s4 ? tim_ed_i_s4 : tim_me_i_s4;
  wire [DW-1:0] tim_p_q_s4 = tim_ontime_s4 ? tim_ed_q_s4 : tim_me_q_s4;

  // cycle 5
  reg tim_emit_s5;
  reg tim_ontime_s5;
  reg tim_flush_s5;
  reg [HW-1:0] tim_out_hdr_s5;
  reg [2*XW-1:0] tim_oh_i_s5;
  reg [2*XW-1:0] tim_oh_q_s5;
  reg signed [DW-1:0] tim_oh3_i_s5;
  reg signed [DW-1:0] tim_oh3_q_s5;
  reg [2*XW-1:0] tim_mh_i_s5;
  reg [2*XW-1:0] tim_mh_q_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tim_emit_s5   <= 1'b0;
      tim_ontime_s5 <= 1'b0;
      tim_flush_s5  <= 1'b0;
    end else begin
      tim_emit_s5   <= tim_emit_s4;
      tim_ontime_s5 <= tim_ontime_s4;
      tim_flush_s5  <= tim_flush_s4;
    end
  end

  always @(posedge clk) begin
    tim_ch_s5 <= tim_ch_s4;
    tim_out_hdr_s5 <= tim_out_hdr_s4;
    tim_oh_i_s5 <= tim_oh_i_s4[0+:2*XW];
    tim_oh_q_s5 <= tim_oh_q_s4[0+:2*XW];
    tim_oh3_i_s5 <= {{(DW - XW) {tim_oh_i_s4[3*XW-1]}}, tim_oh_i_s4[2*XW+:XW]};
    tim_oh3_q_s5 <= {{(DW - XW) {tim_oh_q_s4[3*XW-1]}}, tim_oh_q_s4[2*XW+:XW]};
    tim_mh_i_s5 <= tim_mh_i_s4[0+:2*XW];
    tim_mh_q_s5 <= tim_mh_q_s4[0+:2*XW];
  end

  // interpolators
  wire [XW-1:0] tim_y_i_s5;
  wire [XW-1:0] tim_y_q_s5;
  wire [XW-1:0] tim_y_i_s6;
  wire [XW-1:0] tim_y_q_s6;
  wire [DW-1:0] tim_d_i_s5;
  wire [DW-1:0] tim_d_q_s5;
  wire [DW-1:0] tim_d_i_s6;
  wire [DW-1:0] tim_d_q_s6;

  mcd_tim_farrow #(
      .SW  (XW),
      .FW  (MCD_TIM_SUM_FRAC),
      .DROP(MCD_TIM_PROD_DROP),
      .ZW  (MCD_TIM_SUM_W),
      .DW  (DW)
  ) u_farrow_i (
      .clk(clk),
      .rst_n(rst_n),
      .x0_s1(tim_x0i_s1),
      .x1_s1(tim_x1i_s1),
      .x2_s1(tim_x2i_s1),
      .x3_s1(tim_i_s1),
      .mu_s3(tim_mu_s3),
      .mu2_s3(tim_mu2_s3),
      .mu3_s4(tim_mu3_s4),
      .p_s4(tim_p_i_s4),
      .y_s5(tim_y_i_s5),
      .d_s5(tim_d_i_s5),
      .y_s6(tim_y_i_s6),
      .d_s6(tim_d_i_s6)
  );

  mcd_tim_farrow #(
      .SW  (XW),
      .FW  (MCD_TIM_SUM_FRAC),
      .DROP(MCD_TIM_PROD_DROP),
      .ZW  (MCD_TIM_SUM_W),
      .DW  (DW)
  ) u_farrow_q (
      .clk(clk),
      .rst_n(rst_n),
      .x0_s1(tim_x0q_s1),
      .x1_s1(tim_x1q_s1),
      .x2_s1(tim_x2q_s1),
      .x3_s1(tim_q_s1),
      .mu_s3(tim_mu_s3),
      .mu2_s3(tim_mu2_s3),
      .mu3_s4(tim_mu3_s4),
      .p_s4(tim_p_q_s4),
      .y_s5(tim_y_q_s5),
      .d_s5(tim_d_q_s5),
      .y_s6(tim_y_q_s6),
      .d_s6(tim_d_q_s6)
  );

  // output item
  reg tim_ontime_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tim_vld <= 1'b0;
      tim_hdr <= {HW{1'b0}};
      tim_ontime_s6 <= 1'b0;
    end else begin
      tim_vld <= tim_emit_s5;
      tim_hdr <= tim_out_hdr_s5;
      tim_ontime_s6 <= tim_ontime_s5;
    end
  end

  assign tim_i = tim_y_i_s6;
  assign tim_q = tim_y_q_s6;

  // band-edge values, a flushing strobe clears the mid values of its channel
  assign tim_mid_we_s5 = tim_emit_s5 && (!tim_ontime_s5 || tim_flush_s5);
  assign tim_mid_wdata_s5 = tim_flush_s5 ? {MID_DW{1'b0}} :
      {tim_d_q_s5, tim_d_i_s5, tim_mh_q_s5, tim_y_q_s5, tim_mh_i_s5, tim_y_i_s5};

  // on-time history term 3 y2 - 4 y1 - y3 of the next edge value
  wire signed [DW-1:0] tim_oh1_i_s5 = {{(DW - XW) {tim_oh_i_s5[XW-1]}}, tim_oh_i_s5[0+:XW]};
  wire signed [DW-1:0] tim_oh2_i_s5 = {{(DW - XW) {tim_oh_i_s5[2*XW-1]}}, tim_oh_i_s5[XW+:XW]};
  wire signed [DW-1:0] tim_oh1_q_s5 = {{(DW - XW) {tim_oh_q_s5[XW-1]}}, tim_oh_q_s5[0+:XW]};
  wire signed [DW-1:0] tim_oh2_q_s5 = {{(DW - XW) {tim_oh_q_s5[2*XW-1]}}, tim_oh_q_s5[XW+:XW]};

  // low-passed sample m2 + 2 y1 + m1 for the power estimate, a [1 2 1] filter
  // around the last on-time strobe
  localparam integer PVW = MCD_TIM_PV_W;

  wire signed [PVW-1:0] tim_pvy_i_s5 = {{(PVW - XW) {tim_oh_i_s5[XW-1]}}, tim_oh_i_s5[0+:XW]};
  wire signed [PVW-1:0] tim_pvm1_i_s5 = {{(PVW - XW) {tim_mh_i_s5[XW-1]}}, tim_mh_i_s5[0+:XW]};
  wire signed [PVW-1:0] tim_pvm2_i_s5 = {{(PVW - XW) {tim_mh_i_s5[2*XW-1]}}, tim_mh_i_s5[XW+:XW]};
  wire signed [PVW-1:0] tim_pvy_q_s5 = {{(PVW - XW) {tim_oh_q_s5[XW-1]}}, tim_oh_q_s5[0+:XW]};
  wire signed [PVW-1:0] tim_pvm1_q_s5 = {{(PVW - XW) {tim_mh_q_s5[XW-1]}}, tim_mh_q_s5[0+:XW]};
  wire signed [PVW-1:0] tim_pvm2_q_s5 = {{(PVW - XW) {tim_mh_q_s5[2*XW-1]}}, tim_mh_q_s5[XW+:XW]};

  reg [AW-1:0] tim_ch_s6;
  reg [2*XW-1:0] tim_oh_i_s6;
  reg [2*XW-1:0] tim_oh_q_s6;
  reg signed [DW-1:0] tim_eh_i_s6;
  reg signed [DW-1:0] tim_eh_q_s6;
  reg [PVW-1:0] tim_pv_i_s6;
  reg [PVW-1:0] tim_pv_q_s6;

  always @(posedge clk) begin
    tim_ch_s6   <= tim_ch_s5;
    tim_oh_i_s6 <= tim_oh_i_s5;
    tim_oh_q_s6 <= tim_oh_q_s5;
    tim_eh_i_s6 <= (tim_oh2_i_s5 <<< 1) + tim_oh2_i_s5 - (tim_oh1_i_s5 <<< 2) - tim_oh3_i_s5;
    tim_eh_q_s6 <= (tim_oh2_q_s5 <<< 1) + tim_oh2_q_s5 - (tim_oh1_q_s5 <<< 2) - tim_oh3_q_s5;
    tim_pv_i_s6 <= tim_pvm2_i_s5 + (tim_pvy_i_s5 <<< 1) + tim_pvm1_i_s5;
    tim_pv_q_s6 <= tim_pvm2_q_s5 + (tim_pvy_q_s5 <<< 1) + tim_pvm1_q_s5;
  end

  wire signed [DW-1:0] tim_y_sx_i_s6 = {{(DW - XW) {tim_y_i_s6[XW-1]}}, tim_y_i_s6};
  wire signed [DW-1:0] tim_y_sx_q_s6 = {{(DW - XW) {tim_y_q_s6[XW-1]}}, tim_y_q_s6};
  wire signed [DW-1:0] tim_ed_new_i_s6 = (tim_y_sx_i_s6 <<< 1) + tim_y_sx_i_s6 + tim_eh_i_s6;
  wire signed [DW-1:0] tim_ed_new_q_s6 = (tim_y_sx_q_s6 <<< 1) + tim_y_sx_q_s6 + tim_eh_q_s6;
  wire [EDGE_DW-1:0] tim_edge_wdata_s6 = {
    tim_ed_new_q_s6, tim_ed_new_i_s6, tim_oh_q_s6, tim_y_q_s6, tim_oh_i_s6, tim_y_i_s6
  };

  // timing loop
  mcd_tim_loop #(
      .NUM_CHANNELS(N),
      .AW(AW)
  ) u_loop (
      .clk(clk),
      .rst_n(rst_n),
      .ontime_s2(tim_ontime_s2),
      .flush_s2(tim_flush_s2),
      .ch_s2(tim_ch_s2),
      .sps_s2(tim_sps_s2),
      .acq_s2(tim_acq_s2),
      .trk_s2(tim_trk_s2),
      .narrow_s2(tim_narrow_s2),
      .tag_s2(tim_tag_w_s2),
      .mid_n_s4(tim_mid_s4[2*HIST_W+:2*DW]),
      .pv_i_s6(tim_pv_i_s6),
      .pv_q_s6(tim_pv_q_s6),
      .d_i_s6(tim_d_i_s6),
      .d_q_s6(tim_d_q_s6),
      .step_we_s8(tim_step_we),
      .step_ch_s8(tim_step_waddr),
      .step_s8(tim_step_wdata),
      .step_tag_s8(tim_step_tag_w)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (j = 0; j < N; j = j + 1) begin
        tim_step_tag[j] <= {TW{1'b0}};
      end
    end else if (tim_step_we) begin
      tim_step_tag[tim_step_waddr] <= tim_step_tag_w;
    end
  end

  // per-item contexts, with no forwarding because holdoff rule 1 keeps the
  // items of one channel two cycles apart
  mcd_ram_1r1w #(
      .DW(POS_DW),
      .DEPTH(N)
  ) u_pos_ram (
      .clk(clk),
      .we(tim_pos_we),
      .waddr(tim_pos_waddr),
      .wdata(tim_pos_wdata),
      .re(chflt_vld),
      .raddr(tim_ch_s0),
      .rdata(tim_pos_rdata)
  );

  mcd_ram_1r1w #(
      .DW(LINE_DW),
      .DEPTH(N)
  ) u_line_ram (
      .clk(clk),
      .we(tim_vld_s1),
      .waddr(tim_ch_s1),
      .wdata(tim_line_wdata),
      .re(chflt_vld),
      .raddr(tim_ch_s0),
      .rdata(tim_line_rdata)
  );

  mcd_ram_1r1w #(
      .DW(STEP_DW),
      .DEPTH(N)
  ) u_step_ram (
      .clk(clk),
      .we(tim_step_we),
      .waddr(tim_step_waddr),
      .wdata(tim_step_wdata),
      .re(chflt_vld),
      .raddr(tim_ch_s0),
      .rdata(tim_step_rdata)
  );

  // band-edge contexts, on-time strobes at least 8 cycles apart and mid
  // strobes at least 4
  mcd_ram_1r1w #(
      .DW(EDGE_DW),
      .DEPTH(N)
  ) u_edge_ram (
      .clk(clk),
      .we(tim_ontime_s6),
      .waddr(tim_ch_s6),
      .wdata(tim_edge_wdata_s6),
      .re(tim_ontime_s3),
      .raddr(tim_ch_s3),
      .rdata(tim_edge_rdata)
  );

  mcd_ram_1r1w #(
      .DW(MID_DW),
      .DEPTH(N)
  ) u_mid_ram (
      .clk(clk),
      .we(tim_mid_we_s5),
      .waddr(tim_ch_s5),
      .wdata(tim_mid_wdata_s5),
      .re(tim_emit_s3),
      .raddr(tim_ch_s3),
      .rdata(tim_mid_rdata)
  );

endmodule
