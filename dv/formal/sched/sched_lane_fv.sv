module sched_lane_fv (
    input wire clk,
    input wire [3:0] in_vld,
    input wire [3:0] in_tok,
    input wire [3:0] in_restart,
    input wire [15:0] in_ep,
    input wire [3:0] in_lane,
    input wire [11:0] in_hold_w,
    input wire [3:0] in_sym_end
);

  `include "mcd_defs.vh"

  localparam integer N = 4;
`ifdef SCHED_FV_TWO_LANES
  localparam integer L = 2;
`else
  localparam integer L = 1;
`endif
  localparam integer DEPTH = 8;
  localparam integer AW = 3;
  localparam integer SEQ_W = 8;
  localparam integer LANE_LAT = 3;
  localparam integer PAY_W = 8 + 2 * MCD_SW;

  // reset in the first cycle only
  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  // any offer, any token with any new epoch, any restart, any lane and w, and
  // the items numbered in the order they are accepted
  reg [SEQ_W-1:0] fv_seq_in[0:N-1];
  reg [MCD_EPOCH_W-1:0] fv_ep_in[0:N-1];
  reg [MCD_EPOCH_W-1:0] fv_ep_offer[0:N-1];
  reg [N-1:0] fv_dropping;
  reg [N-1:0] fv_dropped_tok;
  wire [N-1:0] ddc_vld = in_vld & {N{rst_n}};
  reg [N*MCD_HDR_W-1:0] ddc_hdr;
  reg [N*MCD_SW-1:0] ddc_i;
  integer c;
  integer k;
  integer l;

  always @(*) begin
    for (c = 0; c < N; c = c + 1) begin
      ddc_hdr[c*MCD_HDR_W+:MCD_HDR_W] = {
        c[MCD_CH_W-1:0],
        in_tok[c] ? in_ep[c*MCD_EPOCH_W+:MCD_EPOCH_W] : fv_ep_offer[c],
        1'b0,
        in_restart[c],
        1'b0,
        in_tok[c]
      };
      ddc_i[c*MCD_SW+:MCD_SW] = {{(MCD_SW - SEQ_W) {1'b0}}, fv_seq_in[c]};
    end
  end

  always @(posedge clk) begin
    for (c = 0; c < N; c = c + 1) begin
      if (!rst_n) begin
        fv_seq_in[c] <= {SEQ_W{1'b0}};
        fv_ep_in[c] <= {MCD_EPOCH_W{1'b0}};
        fv_ep_offer[c] <= {MCD_EPOCH_W{1'b0}};
        fv_dropping[c] <= 1'b0;
        fv_dropped_tok[c] <= 1'b0;
      end else begin
        if (ddc_vld[c] && in_tok[c]) begin
          fv_ep_offer[c] <= in_ep[c*MCD_EPOCH_W+:MCD_EPOCH_W];
        end
        if (dut.sched_push[c]) begin
          fv_seq_in[c] <= fv_seq_in[c] + 1'b1;
          fv_ep_in[c] <= ddc_hdr[c*MCD_HDR_W+MCD_HDR_EPOCH_LSB+:MCD_EPOCH_W];
          fv_dropping[c] <= 1'b0;
          fv_dropped_tok[c] <= 1'b0;
        end else if (ddc_vld[c]) begin
          fv_dropping[c] <= 1'b1;
          fv_dropped_tok[c] <= fv_dropped_tok[c] | in_tok[c];
        end
      end
    end
  end

  wire [L-1:0] sched_vld;
  wire [L*MCD_HDR_W-1:0] sched_hdr;
  wire [L*MCD_SW-1:0] sched_i;
  wire [L*MCD_SW-1:0] sched_q;
  wire [N-1:0] sched_ovf;

  mcd_sched #(
      .NUM_CHANNELS(N),
      .NUM_LANES(L)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .ddc_vld(ddc_vld),
      .ddc_hdr(ddc_hdr),
      .ddc_i(ddc_i),
      .ddc_q({N * MCD_SW{1'b0}}),
      .ctl_lane(in_lane),
      .ctl_hold_w(in_hold_w),
      .sched_vld(sched_vld),
      .sched_hdr(sched_hdr),
      .sched_i(sched_i),
      .sched_q(sched_q),
      .sched_ovf(sched_ovf)
  );

  // each lane abstracted as a pipe of fixed latency
  reg [LANE_LAT-1:0] lane_vld[0:L-1];
  reg [MCD_HDR_W-1:0] lane_hdr[0:L*LANE_LAT-1];
  reg [SEQ_W-1:0] lane_seq[0:L*LANE_LAT-1];

  always @(posedge clk) begin
    for (l = 0; l < L; l = l + 1) begin
      if (!rst_n) begin
        lane_vld[l] <= {LANE_LAT{1'b0}};
      end else begin
        lane_vld[l] <= {lane_vld[l][LANE_LAT-2:0], sched_vld[l]};
      end
      lane_hdr[l*LANE_LAT] <= sched_hdr[l*MCD_HDR_W+:MCD_HDR_W];
      lane_seq[l*LANE_LAT] <= sched_i[l*MCD_SW+:SEQ_W];
      for (k = 1; k < LANE_LAT; k = k + 1) begin
        lane_hdr[l*LANE_LAT+k] <= lane_hdr[l*LANE_LAT+k-1];
        lane_seq[l*LANE_LAT+k] <= lane_seq[l*LANE_LAT+k-1];
      end
    end
  end

  // lane outputs per channel, at most one lane per channel and cycle
  reg [N-1:0] out_hit;
  reg [N-1:0] out_two;
  reg [N-1:0] out_tok;
  reg [MCD_EPOCH_W-1:0] out_ep[0:N-1];
  reg [SEQ_W-1:0] out_seq[0:N-1];
  reg [N-1:0] out_bad_ch;
  reg [MCD_HDR_W-1:0] out_hdr;

  always @(*) begin
    out_bad_ch = {N{1'b0}};
    for (c = 0; c < N; c = c + 1) begin
      out_hit[c] = 1'b0;
      out_two[c] = 1'b0;
      out_tok[c] = 1'b0;
      out_ep[c]  = {MCD_EPOCH_W{1'b0}};
      out_seq[c] = {SEQ_W{1'b0}};
      for (l = 0; l < L; l = l + 1) begin
        out_hdr = lane_hdr[l*LANE_LAT+LANE_LAT-1];
        if (lane_vld[l][LANE_LAT-1] && out_hdr[MCD_HDR_CH_LSB+:MCD_CH_W] == c) begin
          out_two[c] = out_hit[c];
          out_hit[c] = 1'b1;
          out_tok[c] = out_hdr[MCD_HDR_TOK];
          out_ep[c]  = out_hdr[MCD_HDR_EPOCH_LSB+:MCD_EPOCH_W];
          out_seq[c] = lane_seq[l*LANE_LAT+LANE_LAT-1];
        end
      end
    end
    for (l = 0; l < L; l = l + 1) begin
      out_hdr = lane_hdr[l*LANE_LAT+LANE_LAT-1];
      if (lane_vld[l][LANE_LAT-1] && out_hdr[MCD_HDR_CH_LSB+:MCD_CH_W] >= N) out_bad_ch[l] = 1'b1;
    end
  end

  // what the lane outputs have delivered per channel
  reg [SEQ_W-1:0] fv_seq_out[0:N-1];
  reg [MCD_EPOCH_W-1:0] fv_ep_out[0:N-1];
  reg [N-1:0] fv_sym_open;
  reg [MCD_EPOCH_W-1:0] fv_sym_ep[0:N-1];

  always @(posedge clk) begin
    for (c = 0; c < N; c = c + 1) begin
      if (!rst_n) begin
        fv_seq_out[c]  <= {SEQ_W{1'b0}};
        fv_ep_out[c]   <= {MCD_EPOCH_W{1'b0}};
        fv_sym_open[c] <= 1'b0;
        fv_sym_ep[c]   <= {MCD_EPOCH_W{1'b0}};
      end else if (out_hit[c]) begin
        fv_seq_out[c]  <= fv_seq_out[c] + 1'b1;
        fv_ep_out[c]   <= out_ep[c];
        // a symbol starts at a token or after the previous one ended
        fv_sym_open[c] <= !in_sym_end[c];
        if (out_tok[c] || !fv_sym_open[c]) begin
          fv_sym_ep[c] <= out_ep[c];
        end
      end
    end
  end

  // scheduler outputs per channel and the w each channel runs with
  reg [N-1:0] sched_hit;
  reg [N-1:0] sched_tok;
  reg [MCD_HDR_W-1:0] sched_hdr_lane;
  reg [MCD_HOLD_W-1:0] fv_hold_w_d1[0:N-1];
  reg [MCD_HOLD_W-1:0] fv_hold_w_d2[0:N-1];
  reg [MCD_HOLD_W-1:0] fv_w[0:N-1];
  reg [6:0] fv_hist[0:N-1];
  reg [2:0] fv_n7;
  reg [2:0] fv_weff;
  reg [N-1:0] fv_hold_ok;

  always @(*) begin
    for (c = 0; c < N; c = c + 1) begin
      sched_hit[c] = 1'b0;
      sched_tok[c] = 1'b0;
      for (l = 0; l < L; l = l + 1) begin
        sched_hdr_lane = sched_hdr[l*MCD_HDR_W+:MCD_HDR_W];
        if (sched_vld[l] && sched_hdr_lane[MCD_HDR_CH_LSB+:MCD_CH_W] == c) begin
          sched_hit[c] = 1'b1;
          sched_tok[c] = sched_hdr_lane[MCD_HDR_TOK];
        end
      end
      fv_n7 = 3'd0;
      for (k = 0; k < 7; k = k + 1) fv_n7 = fv_n7 + fv_hist[c][k];
      fv_weff = (fv_w[c] <= 3'd1) ? 3'd1 : fv_w[c];
      fv_hold_ok[c] = !fv_hist[c][0] && (fv_n7 < fv_weff);
    end
  end

  always @(posedge clk) begin
    for (c = 0; c < N; c = c + 1) begin
      fv_hold_w_d1[c] <= in_hold_w[c*MCD_HOLD_W+:MCD_HOLD_W];
      fv_hold_w_d2[c] <= fv_hold_w_d1[c];
      if (!rst_n) begin
        fv_w[c] <= 3'd7;
        fv_hist[c] <= 7'd0;
      end else begin
        fv_hist[c] <= {fv_hist[c][5:0], sched_hit[c]};
        if (sched_hit[c] && sched_tok[c]) begin
          fv_w[c] <= fv_hold_w_d2[c];
        end
      end
    end
  end

  // properties at the ports
  reg [N-1:0] fv_drop;
  always @(posedge clk) begin
    fv_drop <= ddc_vld & ~dut.sched_push;
    if (rst_n) begin
      // an offer is either accepted or reported one cycle later, and after a
      // drop only a restart item is accepted
      assert (sched_ovf == fv_drop);
      for (c = 0; c < N; c = c + 1) begin
        assert (dut.sched_push[c] == (ddc_vld[c] && dut.sched_cnt[c] != DEPTH &&
            (!fv_dropping[c] || in_restart[c])));
        if (out_hit[c]) begin
          // every accepted item once and in order
          assert (!out_two[c]);
          assert (out_seq[c] == fv_seq_out[c]);
          // the epoch moves only with a token
          assert (out_tok[c] || out_ep[c] == fv_ep_out[c]);
          // one epoch per symbol
          if (fv_sym_open[c] && !out_tok[c]) assert (out_ep[c] == fv_sym_ep[c]);
        end
        // no grant ahead of the channel's own loop
        if (sched_hit[c]) assert (fv_hold_ok[c]);
      end
      assert (out_bad_ch == {N{1'b0}});
    end
  end

  // invariants: every undelivered item of a channel, oldest first, carries
  // the next number and the epoch before it unless it has a token
  reg [L-1:0] rd_vld_s1;
  reg [L*MCD_CH_W-1:0] rd_ch_s1;
  genvar gl;
  generate
    for (gl = 0; gl < L; gl = gl + 1) begin : g_rd
      always @(*) begin
        rd_vld_s1[gl] = dut.g_lane[gl].rd_vld_s1;
        rd_ch_s1[gl*MCD_CH_W+:MCD_CH_W] = dut.g_lane[gl].rd_ch_s1;
      end
    end
  endgenerate

  genvar gc;
  generate
    for (gc = 0; gc < N; gc = gc + 1) begin : g_inv
      wire [AW:0] cnt = dut.sched_cnt[gc];
      wire [AW-1:0] rd_ptr = dut.sched_rd_ptr[gc];
      wire [AW-1:0] wr_ptr = dut.sched_wr_ptr[gc];
      wire [PAY_W-1:0] rd_word = dut.sched_rdata[gc*PAY_W+:PAY_W];
      wire tok_s1 = rd_word[PAY_W-8+MCD_HDR_TOK];
      reg fly_s1;
      reg [1:0] fly_s1_num;
      reg [MCD_HDR_W-1:0] hdr;
      reg [SEQ_W-1:0] exp_seq;
      reg [MCD_EPOCH_W-1:0] exp_ep;
      reg [PAY_W-1:0] word;
      reg [AW-1:0] addr;
      reg chain_ok;
      reg ram_ok;
      integer j;
      integer m;

      always @(*) begin
        exp_seq  = fv_seq_out[gc];
        exp_ep   = fv_ep_out[gc];
        chain_ok = 1'b1;
        ram_ok   = 1'b1;

        // lane pipes
        for (j = LANE_LAT - 1; j >= 0; j = j - 1) begin
          for (m = 0; m < L; m = m + 1) begin
            hdr = lane_hdr[m*LANE_LAT+j];
            if (lane_vld[m][j] && hdr[MCD_HDR_CH_LSB+:MCD_CH_W] == gc) begin
              chain_ok = chain_ok && (lane_seq[m*LANE_LAT+j] == exp_seq) &&
                  (hdr[MCD_HDR_EPOCH_LSB+:MCD_EPOCH_W] == exp_ep || hdr[MCD_HDR_TOK]);
              exp_seq = exp_seq + 1'b1;
              exp_ep = hdr[MCD_HDR_EPOCH_LSB+:MCD_EPOCH_W];
            end
          end
        end

        // scheduler outputs
        for (m = 0; m < L; m = m + 1) begin
          hdr = sched_hdr[m*MCD_HDR_W+:MCD_HDR_W];
          if (sched_vld[m] && hdr[MCD_HDR_CH_LSB+:MCD_CH_W] == gc) begin
            chain_ok = chain_ok && (sched_i[m*MCD_SW+:SEQ_W] == exp_seq) &&
                (hdr[MCD_HDR_EPOCH_LSB+:MCD_EPOCH_W] == exp_ep || hdr[MCD_HDR_TOK]) &&
                !hdr[MCD_HDR_FLUSH] && !hdr[MCD_HDR_ONTIME];
            exp_seq = exp_seq + 1'b1;
            exp_ep = hdr[MCD_HDR_EPOCH_LSB+:MCD_EPOCH_W];
          end
        end

        // read in the grant cycle
        fly_s1 = 1'b0;
        fly_s1_num = 2'd0;
        for (m = 0; m < L; m = m + 1) begin
          if (rd_vld_s1[m] && rd_ch_s1[m*MCD_CH_W+:MCD_CH_W] == gc) begin
            fly_s1 = 1'b1;
            fly_s1_num = fly_s1_num + 1'b1;
          end
        end
        if (fly_s1) begin
          chain_ok = chain_ok && (rd_word[MCD_SW+:SEQ_W] == exp_seq) &&
              (rd_word[PAY_W-8+MCD_HDR_EPOCH_LSB+:MCD_EPOCH_W] == exp_ep || tok_s1) &&
              !rd_word[PAY_W-8+MCD_HDR_FLUSH] && !rd_word[PAY_W-8+MCD_HDR_ONTIME];
          exp_seq = exp_seq + 1'b1;
          exp_ep = rd_word[PAY_W-8+MCD_HDR_EPOCH_LSB+:MCD_EPOCH_W];
        end

        // buffer entries
        for (j = 0; j < DEPTH; j = j + 1) begin
          addr = rd_ptr + j[AW-1:0];
          word = dut.g_ch[gc].u_pay.g_array.mem[addr];
          if (j < cnt) begin
            ram_ok = ram_ok && (word[MCD_SW+:SEQ_W] == exp_seq) &&
                (word[PAY_W-8+MCD_HDR_EPOCH_LSB+:MCD_EPOCH_W] == exp_ep || word[PAY_W-8+MCD_HDR_TOK]) &&
                !word[PAY_W-8+MCD_HDR_FLUSH] && !word[PAY_W-8+MCD_HDR_ONTIME];
            exp_seq = exp_seq + 1'b1;
            exp_ep = word[PAY_W-8+MCD_HDR_EPOCH_LSB+:MCD_EPOCH_W];
          end
        end
      end

      always @(posedge clk) begin
        if (rst_n) begin
          assert (cnt <= DEPTH);
          assert (wr_ptr == rd_ptr + cnt[AW-1:0]);
          assert (fly_s1_num <= 2'd1);
          assert (chain_ok);
          assert (ram_ok);
          assert (exp_seq == fv_seq_in[gc]);
          assert (exp_ep == fv_ep_in[gc]);
          assert (dut.sched_dropping[gc] == fv_dropping[gc]);
          assert (dut.sched_dropped_tok[gc] == fv_dropped_tok[gc]);
          assert (fv_dropped_tok[gc] || fv_ep_offer[gc] == fv_ep_in[gc]);
          assert (!fv_sym_open[gc] || fv_sym_ep[gc] == fv_ep_out[gc]);
          assert (dut.sched_hist[gc][0] == fly_s1);
          assert (dut.sched_hist[gc][1] == sched_hit[gc]);
          assert (dut.sched_hist[gc][6:2] == fv_hist[gc][4:0]);
          assert (dut.sched_w_act[gc] == (fly_s1 && tok_s1 ? fv_hold_w_d1[gc] :
              (sched_hit[gc] && sched_tok[gc] ? fv_hold_w_d2[gc] : fv_w[gc])));
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst_n) begin
      for (l = 0; l < L; l = l + 1) begin
        assert (!rd_vld_s1[l] || rd_ch_s1[l*MCD_CH_W+:MCD_CH_W] < N);
      end
    end
  end

  // a channel ranked by one lane is not granted by the other before the
  // ranked decision is made
  localparam integer SLOT_W = 1 + MCD_CH_W + 8;
  generate
    if (L > 1) begin : g_two
      for (gl = 0; gl < L; gl = gl + 1) begin : g_lane
        wire [3*SLOT_W-1:0] rank_s1 = dut.g_lane[gl].u_arb.arb_rank_s1;
        wire [2*SLOT_W-1:0] top_s2 = dut.g_lane[gl].u_arb.arb_top_s2;
        wire other_g1_vld = dut.g_lane[1-gl].u_arb.arb_g1_vld;
        wire [MCD_CH_W-1:0] other_g1_ch = dut.g_lane[1-gl].u_arb.arb_g1_ch;
        wire other_g2_vld = dut.g_lane[1-gl].u_arb.arb_g2_vld;
        wire [MCD_CH_W-1:0] other_g2_ch = dut.g_lane[1-gl].u_arb.arb_g2_ch;
        integer r;

        always @(posedge clk) begin
          if (rst_n) begin
            for (r = 0; r < 3; r = r + 1) begin
              if (rank_s1[r*SLOT_W]) begin
                assert (!other_g1_vld || other_g1_ch != rank_s1[r*SLOT_W+1+:MCD_CH_W]);
              end
            end
            for (r = 0; r < 2; r = r + 1) begin
              if (top_s2[r*SLOT_W]) begin
                assert (!other_g1_vld || other_g1_ch != top_s2[r*SLOT_W+1+:MCD_CH_W]);
                assert (!other_g2_vld || other_g2_ch != top_s2[r*SLOT_W+1+:MCD_CH_W]);
              end
            end
          end
        end
      end
    end
  endgenerate

endmodule
