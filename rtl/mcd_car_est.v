module mcd_car_est #(
    parameter integer NUM_CHANNELS = 8,
    parameter integer ANG_AW = ((NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1) + 1
) (
    clk,
    rst_n,
    eq_vld,
    eq_hdr,
    eq_mf_i,
    eq_mf_q,
    est_mod_s1,
    est_gain_s1,
    est_count_s7,
    est_run_s7,
    est_track_s7,
    est_sync_hist_new_s7,
    est_sync_hist_s7,
    est_ang_re_s6,
    est_ang_raddr_s6,
    est_ang_rdata_s7
);

  `include "mcd_defs.vh"
  `include "mcd_car_defs.vh"

  input wire clk;
  input wire rst_n;

  // every lane item
  input wire eq_vld;
  input wire [MCD_HDR_W-1:0] eq_hdr;
  input wire [MCD_SW-1:0] eq_mf_i;
  input wire [MCD_SW-1:0] eq_mf_q;
  input wire [MCD_MOD_W-1:0] est_mod_s1;
  input wire [CAR_DROOP_GAIN_W-1:0] est_gain_s1;

  // count, run and tracking flag of an on-time item from the symbol pipeline
  input wire [CAR_COUNT_W-1:0] est_count_s7;
  input wire est_run_s7;
  input wire est_track_s7;

  // correlator history of an on-time item, kept in the history context
  input wire [CAR_SYNC_HIST_W-1:0] est_sync_hist_new_s7;
  output wire [CAR_SYNC_HIST_W-1:0] est_sync_hist_s7;

  // angle words for the symbol pipeline
  input wire est_ang_re_s6;
  input wire [ANG_AW-1:0] est_ang_raddr_s6;
  output wire [CAR_ANGLE_W-1:0] est_ang_rdata_s7;

  localparam integer N = NUM_CHANNELS;
  localparam integer AW = (N > 1) ? $clog2(N) : 1;
  localparam integer A_W = CAR_ANGLE_W;
  localparam integer S_W = CAR_SUM_W;
  localparam integer HIST_W = A_W * (CAR_HIST_DEPTH + 1);
  localparam integer HIST_CTX_W = HIST_W + CAR_SYNC_HIST_W;
  localparam integer SUM_CTX_W = 2 * CAR_SUMS * S_W;
  localparam integer TERMS_W = 2 * CAR_SUMS * CAR_TERM_W;
  localparam integer LAST_STAGE = CAR_EST_WRITE_CYCLE;

  // header pipeline from cycle 0 to the angle write
  reg                            est_vld_q  [1:LAST_STAGE];
  reg                            est_ot_q   [1:LAST_STAGE];
  reg                            est_flush_q[1:LAST_STAGE];
  reg     [              AW-1:0] est_ch_q   [1:LAST_STAGE];
  reg     [                 1:0] est_mod_q  [         2:9];
  reg     [CAR_DROOP_GAIN_W-1:0] est_gain_q [2:LAST_STAGE];
  integer                        stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 1; stage <= LAST_STAGE; stage = stage + 1) begin
        est_vld_q[stage] <= 1'b0;
      end
    end else begin
      est_vld_q[1] <= eq_vld;
      for (stage = 2; stage <= LAST_STAGE; stage = stage + 1) begin
        est_vld_q[stage] <= est_vld_q[stage-1];
      end
    end
  end

  always @(posedge clk) begin
    est_ot_q[1] <= eq_hdr[MCD_HDR_ONTIME];
    est_flush_q[1] <= eq_hdr[MCD_HDR_FLUSH];
    est_ch_q[1] <= eq_hdr[MCD_HDR_CH_LSB+:AW];
    est_mod_q[2] <= est_mod_s1;
    est_gain_q[2] <= est_gain_s1;
    for (stage = 2; stage <= LAST_STAGE; stage = stage + 1) begin
      est_ot_q[stage] <= est_ot_q[stage-1];
      est_flush_q[stage] <= est_flush_q[stage-1];
      est_ch_q[stage] <= est_ch_q[stage-1];
    end
    for (stage = 3; stage <= LAST_STAGE; stage = stage + 1) begin
      est_gain_q[stage] <= est_gain_q[stage-1];
    end
    for (stage = 3; stage <= 9; stage = stage + 1) begin
      est_mod_q[stage] <= est_mod_q[stage-1];
    end
  end

  // angle of the matched-filter sample, cycles 0 to 6
  wire [A_W-1:0] est_phi_s7;

  mcd_car_cordic #(
      .IN_W(MCD_SW)
  ) u_sample_cordic (
      .clk(clk),
      .cordic_x(eq_mf_i),
      .cordic_y(eq_mf_q),
      .cordic_angle(est_phi_s7)
  );

  // history context, read in cycle 6 and written in cycle 7, with the correlator
  // history above the angles
  wire [HIST_CTX_W-1:0] est_hist_rdata_s7;
  wire [HIST_CTX_W-1:0] est_ctx_s7 = est_flush_q[7] ? {HIST_CTX_W{1'b0}} : est_hist_rdata_s7;
  wire [HIST_W-1:0] est_hist_s7 = est_ctx_s7[HIST_W-1:0];
  wire [A_W-1:0] est_h_s7 = est_hist_s7[A_W-1:0];
  wire [HIST_W-1:0] est_hist_next_s7 = est_ot_q[7] ?
      {est_hist_s7[HIST_W-A_W-1:A_W], est_phi_s7, est_phi_s7} :
      {est_hist_s7[HIST_W-1:A_W], est_phi_s7};

  assign est_sync_hist_s7 = est_ctx_s7[HIST_W+:CAR_SYNC_HIST_W];
  wire [CAR_SYNC_HIST_W-1:0] est_sync_hist_next_s7 = est_ot_q[7] ? est_sync_hist_new_s7 :
      est_sync_hist_s7;

  mcd_ram_1r1w #(
      .DW(HIST_CTX_W),
      .DEPTH(N)
  ) u_hist_ram (
      .clk(clk),
      .we(est_vld_q[7]),
      .waddr(est_ch_q[7]),
      .wdata({est_sync_hist_next_s7, est_hist_next_s7}),
      .re(est_vld_q[6]),
      .raddr(est_ch_q[6]),
      .rdata(est_hist_rdata_s7)
  );

  // angle differences to g1, g2, g4, g8 and g16, times M
  reg [CAR_LAGS*A_W-1:0] est_pow_s7;
  reg [A_W-1:0] est_diff_s7;
  integer lag;

  always @(*) begin
    for (lag = 0; lag < CAR_LAGS; lag = lag + 1) begin
      est_diff_s7 = est_phi_s7 - est_hist_s7[(1<<lag)*A_W+:A_W];
      case (est_mod_q[7])
        MCD_MOD_BPSK: est_pow_s7[lag*A_W+:A_W] = est_diff_s7 << 1;
        MCD_MOD_QPSK: est_pow_s7[lag*A_W+:A_W] = est_diff_s7 << 2;
        default: est_pow_s7[lag*A_W+:A_W] = est_diff_s7 << 3;
      endcase
    end
  end

  // window events of an on-time item
  wire est_8psk_s7 = (est_mod_q[7] != MCD_MOD_BPSK) && (est_mod_q[7] != MCD_MOD_QPSK);
  wire [11:0] est_close_s7 = est_8psk_s7 ? CAR_EST_CLOSE_8PSK[11:0] : CAR_EST_CLOSE_BQ[11:0];
  wire est_block_zero_s7 = est_8psk_s7 ? (est_count_s7[10:0] == 11'd0) :
      (est_count_s7[9:0] == 10'd0);
  wire est_acq_s7 = est_ot_q[7] & ~est_run_s7;
  wire [11:0] est_rel_s7 = est_count_s7 - est_close_s7;
  wire est_clear_l_s7 = est_acq_s7 && (est_count_s7 == 12'd0);
  wire est_close_l_s7 = est_ot_q[7] && !est_clear_l_s7 &&
      (est_run_s7 ? est_block_zero_s7 : (est_rel_s7 == 12'd0));
  wire est_recheck_s7 = est_ot_q[7] && est_run_s7 && !est_track_s7 && (est_mod_q[7] == MCD_MOD_QPSK);
  wire est_add_q_s7 = (est_acq_s7 && (est_rel_s7 >= 12'd3072)) ||
      (est_recheck_s7 && (est_rel_s7 >= CAR_RECHECK_FIRST[11:0]) &&
      (est_rel_s7 <= CAR_RECHECK_LAST[11:0]));
  wire est_clear_q_s7 = est_acq_s7 && (est_rel_s7 == 12'd3071);

  // Q1 to Q16 close at E + 3 to E + 7, or at E + 551 to E + 555 on the centred
  // stream, two symbols before their angles are read. Each window has ended
  // before, so the sums are those of its last symbol.
  reg [CAR_LAGS-1:0] est_close_p_s7;
  integer step;

  always @(*) begin
    for (step = 0; step < CAR_LAGS; step = step + 1) begin
      est_close_p_s7[step] = (est_acq_s7 && (est_rel_s7 == step[11:0] + CAR_CLOSE_P1[11:0])) ||
          (est_recheck_s7 && (est_rel_s7 == step[11:0] + CAR_RECHECK_CLOSE[11:0]));
    end
  end

  reg [A_W-1:0] est_delta_s8;
  reg [CAR_LAGS*A_W-1:0] est_pow_s8;
  reg est_clear_l_s8;
  reg est_close_l_s8;
  reg est_check_s8;
  reg est_add_q_s8;
  reg est_clear_q_s8;
  reg [CAR_LAGS-1:0] est_close_p_s8;

  always @(posedge clk) begin
    est_delta_s8 <= est_phi_s7 - est_h_s7;
    est_pow_s8 <= est_pow_s7;
    est_clear_l_s8 <= est_clear_l_s7;
    est_close_l_s8 <= est_close_l_s7;
    est_check_s8 <= est_run_s7;
    est_add_q_s8 <= est_add_q_s7;
    est_clear_q_s8 <= est_clear_q_s7;
    est_close_p_s8 <= est_close_p_s7;
  end

  // phasors of the six angles
  wire [TERMS_W-1:0] est_terms_s8;
  wire [CAR_SUMS*A_W-1:0] est_term_angles_s8 = {est_pow_s8, est_delta_s8};
  genvar term;
  generate
    for (term = 0; term < CAR_SUMS; term = term + 1) begin : g_phasor
      mcd_car_phasor u_phasor (
          .phasor_angle(est_term_angles_s8[term*A_W+:A_W]),
          .phasor_cos  (est_terms_s8[2*term*CAR_TERM_W+:CAR_TERM_W]),
          .phasor_sin  (est_terms_s8[(2*term+1)*CAR_TERM_W+:CAR_TERM_W])
      );
    end
  endgenerate

  reg [TERMS_W-1:0] est_terms_s9;
  reg est_clear_l_s9;
  reg est_close_l_s9;
  reg est_check_s9;
  reg est_add_q_s9;
  reg est_clear_q_s9;
  reg [CAR_LAGS-1:0] est_close_p_s9;

  always @(posedge clk) begin
    est_terms_s9   <= est_terms_s8;
    est_clear_l_s9 <= est_clear_l_s8;
    est_close_l_s9 <= est_close_l_s8;
    est_check_s9   <= est_check_s8;
    est_add_q_s9   <= est_add_q_s8;
    est_clear_q_s9 <= est_clear_q_s8;
    est_close_p_s9 <= est_close_p_s8;
  end

  // sum context, read in cycle 8 and written in cycle 9
  wire [SUM_CTX_W-1:0] est_sum_rdata_s9;
  wire [SUM_CTX_W-1:0] est_sum_s9 = est_flush_q[9] ? {SUM_CTX_W{1'b0}} : est_sum_rdata_s9;
  reg [SUM_CTX_W-1:0] est_sum_next_s9;
  reg [SUM_CTX_W-1:0] est_sum_write_s9;
  integer part;
  integer sum;

  always @(*) begin
    for (part = 0; part < 2 * CAR_SUMS; part = part + 1) begin
      if ((part < 2) || est_add_q_s9) begin
        est_sum_next_s9[part*S_W+:S_W] = est_sum_s9[part*S_W+:S_W] + {
          {(S_W - CAR_TERM_W) {est_terms_s9[part*CAR_TERM_W+CAR_TERM_W-1]}},
          est_terms_s9[part*CAR_TERM_W+:CAR_TERM_W]
        };
      end else begin
        est_sum_next_s9[part*S_W+:S_W] = est_sum_s9[part*S_W+:S_W];
      end
    end
    est_sum_write_s9 = est_sum_next_s9;
    if (est_clear_l_s9 || est_close_l_s9) begin
      est_sum_write_s9[0+:2*S_W] = {2 * S_W{1'b0}};
    end
    for (sum = 0; sum < CAR_LAGS; sum = sum + 1) begin
      if (est_clear_q_s9 || est_close_p_s9[sum]) begin
        est_sum_write_s9[(sum+1)*2*S_W+:2*S_W] = {2 * S_W{1'b0}};
      end
    end
  end

  mcd_ram_1r1w #(
      .DW(SUM_CTX_W),
      .DEPTH(N)
  ) u_sum_ram (
      .clk(clk),
      .we(est_vld_q[9]),
      .waddr(est_ch_q[9]),
      .wdata(est_sum_write_s9),
      .re(est_vld_q[8]),
      .raddr(est_ch_q[8]),
      .rdata(est_sum_rdata_s9)
  );

  // closed sum to the second angle computation, at most one per item
  reg est_req_s10;
  reg est_slot_s10;
  reg est_lag_s10;
  reg [2*S_W-1:0] est_req_sum_s10;
  reg est_slot_s9;
  reg [2*S_W-1:0] est_req_sum_s9;
  integer kind;

  always @(*) begin
    est_slot_s9 = 1'b0;
    est_req_sum_s9 = est_sum_next_s9[0+:2*S_W];
    for (kind = 0; kind < CAR_LAGS; kind = kind + 1) begin
      if (est_close_p_s9[kind]) begin
        est_slot_s9 = !kind[0];
        est_req_sum_s9 = est_sum_next_s9[(kind+1)*2*S_W+:2*S_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_req_s10 <= 1'b0;
    end else begin
      est_req_s10 <= est_vld_q[9] & (est_close_l_s9 | (|est_close_p_s9));
    end
  end

  always @(posedge clk) begin
    est_slot_s10 <= est_slot_s9;
    // the droop gain scales the lag-one angle of a lock check only, because
    // mcd_mf takes the first estimate behind a droop-compensated design
    est_lag_s10 <= est_close_l_s9 && est_check_s9 && !(|est_close_p_s9);
    est_req_sum_s10 <= est_req_sum_s9;
  end

  wire [A_W-1:0] est_angle_s17;

  mcd_car_cordic #(
      .IN_W(S_W)
  ) u_sum_cordic (
      .clk(clk),
      .cordic_x(est_req_sum_s10[0+:S_W]),
      .cordic_y(est_req_sum_s10[S_W+:S_W]),
      .cordic_angle(est_angle_s17)
  );

  reg est_req_q [11:17];
  reg est_slot_q[11:17];
  reg est_lag_q [11:17];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 11; stage <= 17; stage = stage + 1) begin
        est_req_q[stage] <= 1'b0;
      end
    end else begin
      est_req_q[11] <= est_req_s10;
      for (stage = 12; stage <= 17; stage = stage + 1) begin
        est_req_q[stage] <= est_req_q[stage-1];
      end
    end
  end

  always @(posedge clk) begin
    est_slot_q[11] <= est_slot_s10;
    est_lag_q[11]  <= est_lag_s10;
    for (stage = 12; stage <= 17; stage = stage + 1) begin
      est_slot_q[stage] <= est_slot_q[stage-1];
      est_lag_q[stage]  <= est_lag_q[stage-1];
    end
  end

  // lag-one angle times the droop gain, rounded and saturated
  localparam integer GAINED_W = A_W + CAR_DROOP_GAIN_W - CAR_DROOP_SHIFT + 1;
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [A_W+CAR_DROOP_GAIN_W:0] est_scaled_s17 = $signed(
      est_angle_s17
  ) * $signed(
      {1'b0, est_gain_q[17]}
  ) + 32;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [GAINED_W-1:0] est_gained_s17 = est_scaled_s17[CAR_DROOP_SHIFT+:GAINED_W];
  wire [GAINED_W-A_W:0] est_top_s17 = est_gained_s17[GAINED_W-1:A_W-1];
  wire est_fits_s17 = (est_top_s17 == {(GAINED_W - A_W + 1) {1'b0}}) ||
      (est_top_s17 == {(GAINED_W - A_W + 1) {1'b1}});
  wire [A_W-1:0] est_sat_s17 = est_fits_s17 ? est_gained_s17[A_W-1:0] :
      {est_gained_s17[GAINED_W-1], {(A_W - 1) {~est_gained_s17[GAINED_W-1]}}};
  wire [A_W-1:0] est_angle_w_s17 = est_lag_q[17] ? est_sat_s17 : est_angle_s17;

  // Two angle words per channel, A, P2 and P8 in slot 0 and P1, P4 and P16 in
  // slot 1. Each angle is read before the next one of its slot is written.
  mcd_ram_1r1w #(
      .DW(A_W),
      .DEPTH(CAR_ANG_SLOTS << AW),
      .AW(ANG_AW)
  ) u_angle_ram (
      .clk(clk),
      .we(est_req_q[17]),
      .waddr({est_slot_q[17], est_ch_q[17]}),
      .wdata(est_angle_w_s17),
      .re(est_ang_re_s6),
      .raddr(est_ang_raddr_s6),
      .rdata(est_ang_rdata_s7)
  );

endmodule
