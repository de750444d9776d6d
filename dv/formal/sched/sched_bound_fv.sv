module sched_bound_fv (
    input wire clk,
    input wire [3:0] in_vld,
    input wire [3:0] in_tok,
    input wire [3:0] in_restart,
    input wire [11:0] in_hold_w
);

  `include "mcd_defs.vh"

  localparam integer N = 4;
  localparam integer DEPTH = 8;
  localparam integer AW = 3;
  localparam integer TS_W = 8;
  localparam integer HOLD_SPAN = 8;
  localparam integer SLOT_W = 1 + MCD_CH_W + TS_W;

  // an eligible head is granted after at most one grant of every older entry
  // of the other channels, and an entry waits at most this long
  localparam integer ELIG_BOUND = (N - 1) * DEPTH;
  localparam integer AGE_BOUND = 1 + HOLD_SPAN * (DEPTH - 1) + (HOLD_SPAN - 1) + ELIG_BOUND;

  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  // any offer, token, restart and w
  wire [N-1:0] ddc_vld = in_vld & {N{rst_n}};
  reg [N*MCD_HDR_W-1:0] ddc_hdr;

  always @(*) begin
    for (int c = 0; c < N; c++) begin
      ddc_hdr[c*MCD_HDR_W+:MCD_HDR_W] = {
        c[MCD_CH_W-1:0], 4'd0, 1'b0, in_restart[c], in_restart[c] | in_tok[c], in_tok[c]
      };
    end
  end

  wire sched_vld;
  wire [MCD_HDR_W-1:0] sched_hdr;
  wire [MCD_SW-1:0] sched_i;
  wire [MCD_SW-1:0] sched_q;
  wire [N-1:0] sched_ovf;

  mcd_sched #(
      .NUM_CHANNELS(N),
      .NUM_LANES(1)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .ddc_vld(ddc_vld),
      .ddc_hdr(ddc_hdr),
      .ddc_i({N * MCD_SW{1'b0}}),
      .ddc_q({N * MCD_SW{1'b0}}),
      .ctl_lane({N{1'b0}}),
      .ctl_hold_w(in_hold_w),
      .sched_vld(sched_vld),
      .sched_hdr(sched_hdr),
      .sched_i(sched_i),
      .sched_q(sched_q),
      .sched_ovf(sched_ovf)
  );

  wire grant_vld = dut.sched_grant_vld[0];
  wire [MCD_CH_W-1:0] grant_ch = dut.sched_grant_ch[MCD_CH_W-1:0];
  wire g1_vld = dut.g_lane[0].u_arb.arb_g1_vld;
  wire [MCD_CH_W-1:0] g1_ch = dut.g_lane[0].u_arb.arb_g1_ch;
  wire g2_vld = dut.g_lane[0].u_arb.arb_g2_vld;
  wire [MCD_CH_W-1:0] g2_ch = dut.g_lane[0].u_arb.arb_g2_ch;
  wire [N-1:0] vis_s1 = dut.g_lane[0].u_arb.arb_vis_s1;
  wire [N-1:0] vis_s2 = dut.g_lane[0].u_arb.arb_vis_s2;
  wire [3*SLOT_W-1:0] rank_s1 = dut.g_lane[0].u_arb.arb_rank_s1;
  wire [2*SLOT_W-1:0] top_s2 = dut.g_lane[0].u_arb.arb_top_s2;

  // arrival order as the arbiter ranks it, ties to the lower channel
  function automatic older(input [TS_W-1:0] ts_a, input integer ch_a, input [TS_W-1:0] ts_b,
                           input integer ch_b);
    reg [TS_W-1:0] diff;
    begin
      diff  = ts_b - ts_a;
      older = (diff != 0 && !diff[TS_W-1]) || (diff == 0 && ch_a < ch_b);
    end
  endfunction

  function automatic [2:0] weff_of(input [2:0] w);
    weff_of = (w <= 3'd1) ? 3'd1 : w;
  endfunction

  // entries by channel and buffer slot
  reg [TS_W-1:0] ts[0:N*DEPTH-1];
  reg [TS_W-1:0] age[0:N*DEPTH-1];
  reg [AW-1:0] pos[0:N*DEPTH-1];
  reg [N*DEPTH-1:0] present;
  reg [4:0] ahead[0:N*DEPTH-1];

  // head now, and head one cycle ago, which is the entry popped then
  reg [TS_W-1:0] head_ts[0:N-1];
  reg [TS_W-1:0] head_age[0:N-1];
  reg [4:0] head_ahead[0:N-1];
  reg [TS_W-1:0] prev_ts[0:N-1];
  reg [TS_W-1:0] prev_age[0:N-1];
  reg [N-1:0] prev_vld;

  // holdoff, now and as the ranking saw it one and two cycles ago
  reg [2:0] hold_left[0:N-1];
  reg [N-1:0] elig;
  reg [N-1:0] free_s1;
  reg [N-1:0] free_s2;
  reg [N-1:0] legal_s1;
  reg [N-1:0] g1_hot;
  reg [N-1:0] g2_hot;

  always @(*) begin
    for (int c = 0; c < N; c++) begin
      reg [6:0] hist;
      reg [2:0] w_now;
      reg [2:0] w_old;
      reg [2:0] grants;
      reg [AW-1:0] prev_ptr;

      hist = dut.sched_hist[c];
      w_now = weff_of(dut.sched_w_act[c]);
      w_old = weff_of(dut.sched_w_q[c]);
      g1_hot[c] = g1_vld && g1_ch == c;
      g2_hot[c] = g2_vld && g2_ch == c;

      for (int k = 0; k < DEPTH; k++) begin
        ts[c*DEPTH+k] = dut.sched_ent_ts[c*DEPTH+k];
        age[c*DEPTH+k] = dut.sched_ts_now - ts[c*DEPTH+k];
        pos[c*DEPTH+k] = k[AW-1:0] - dut.sched_rd_ptr[c];
        present[c*DEPTH+k] = ({1'b0, pos[c*DEPTH+k]} < dut.sched_cnt[c]);
      end

      head_ts[c] = dut.sched_ent_ts[c*DEPTH+dut.sched_rd_ptr[c]];
      head_age[c] = dut.sched_ts_now - head_ts[c];
      prev_ptr = dut.sched_rd_ptr[c] - hist[0];
      prev_ts[c] = dut.sched_ent_ts[c*DEPTH+prev_ptr];
      prev_age[c] = dut.sched_ts_now - prev_ts[c];
      prev_vld[c] = hist[0] || (dut.sched_cnt[c] != 0 && head_age[c] >= 2);

      // cycles until the holdoff lets the channel go, if it is not granted
      hold_left[c] = 3'd7;
      for (int d = HOLD_SPAN - 2; d >= 0; d--) begin
        reg [6:0] shifted;
        shifted = hist << d;
        grants  = 3'd0;
        for (int j = 0; j < 7; j++) grants = grants + shifted[j];
        if (!shifted[0] && grants < w_now) hold_left[c] = d[2:0];
      end
      elig[c] = (dut.sched_cnt[c] != 0) && (hold_left[c] == 3'd0);

      // holdoff rule 2 for the decision two cycles ahead, as tested then
      grants  = 3'd0;
      for (int j = 1; j < 6; j++) grants = grants + hist[j];
      free_s1[c] = grants < w_old;
      grants = 3'd0;
      for (int j = 2; j < 7; j++) grants = grants + hist[j];
      free_s2[c] = grants < w_old;

      // the last grant met both holdoff rules with the w then in force
      grants = 3'd0;
      for (int j = 1; j < 7; j++) grants = grants + hist[j];
      legal_s1[c] = !hist[0] || (!hist[1] && grants < w_old);
    end

    for (int c = 0; c < N; c++) begin
      for (int k = 0; k < DEPTH; k++) begin
        ahead[c*DEPTH+k] = 5'd0;
        for (int d = 0; d < N; d++) begin
          for (int j = 0; j < DEPTH; j++) begin
            if (d != c && present[d*DEPTH+j] && older(ts[d*DEPTH+j], d, ts[c*DEPTH+k], c)) begin
              ahead[c*DEPTH+k] = ahead[c*DEPTH+k] + 1'b1;
            end
          end
        end
      end
      head_ahead[c] = ahead[c*DEPTH+dut.sched_rd_ptr[c]];
    end
  end

  // consecutive cycles a channel has been eligible and not granted
  reg [5:0] elig_wait[0:N-1];

  always @(posedge clk) begin
    for (int c = 0; c < N; c++) begin
      if (!rst_n || !elig[c] || (grant_vld && grant_ch == c)) begin
        elig_wait[c] <= 6'd0;
      end else begin
        elig_wait[c] <= elig_wait[c] + 1'b1;
      end
    end
  end

  // properties
  always @(*) begin
    if (rst_n) begin
      for (int c = 0; c < N; c++) begin
        // granted within the bound, never ahead of the holdoff
        assert (elig_wait[c] <= ELIG_BOUND);
        if (grant_vld && grant_ch == c) assert (elig[c]);

        // work conserving and oldest first, ties to the lower channel
        if (elig[c]) begin
          assert (grant_vld);
          assert ((head_age[grant_ch] > head_age[c]) ||
              (head_age[grant_ch] == head_age[c] && grant_ch <= c));
        end
      end
      assert (!grant_vld || grant_ch < N);
    end
  end

  // buffers, ages and the wait budget of every entry
  always @(*) begin
    if (rst_n) begin
      for (int c = 0; c < N; c++) begin
        assert (dut.sched_cnt[c] <= DEPTH);
        assert (dut.sched_wr_ptr[c] == dut.sched_rd_ptr[c] + dut.sched_cnt[c][AW-1:0]);
        assert (dut.sched_hist[c][0] == g1_hot[c]);
        assert (dut.sched_hist[c][1] == g2_hot[c]);
        assert (legal_s1[c]);
        for (int j = 0; j < 6; j++) assert (!(dut.sched_hist[c][j] && dut.sched_hist[c][j+1]));
        assert (elig_wait[c] == 6'd0 || elig[c]);
        if (elig[c]) assert (elig_wait[c] + head_ahead[c] <= ELIG_BOUND);
        if (dut.sched_hist[c][0]) assert (prev_age[c] >= 2 && prev_age[c] <= AGE_BOUND + 1);
        for (int k = 0; k < DEPTH; k++) begin
          if (present[c*DEPTH+k]) begin
            assert (age[c*DEPTH+k] != 0 && age[c*DEPTH+k] <= AGE_BOUND);
            assert (age[c*DEPTH+k] + HOLD_SPAN * pos[c*DEPTH+k] + hold_left[c] +
                ahead[c*DEPTH+k] <= AGE_BOUND);
          end
          if (present[c*DEPTH+k] && pos[c*DEPTH+k] != DEPTH - 1 &&
              present[c*DEPTH+((k+1)%DEPTH)]) begin
            assert (age[c*DEPTH+((k+1)%DEPTH)] < age[c*DEPTH+k]);
          end
        end
      end
    end
  end

  // the ranking of one and two cycles ago against the buffers now
  always @(*) begin
    if (rst_n) begin
      reg [3*SLOT_W-1:0] slots;
      reg [N-1:0] cand;
      reg [N-1:0] kept;
      reg [2:0] slot_num;
      reg [2:0] kept_num;
      reg [2:0] cand_num;
      reg [MCD_CH_W-1:0] slot_ch;
      reg [TS_W-1:0] slot_ts;

      assert (!g1_vld || g1_ch < N);
      assert (!g2_vld || g2_ch < N);
      assert (!(g1_vld && g2_vld && g1_ch == g2_ch));

      for (int c = 0; c < N; c++) begin
        assert (vis_s1[c] == (prev_vld[c] && free_s1[c]));
        assert (g2_hot[c] ? vis_s2[c] : (vis_s2[c] == (prev_vld[c] && prev_age[c] >= 3 && free_s2[c])));
      end

      // three slots ranked one cycle ago, two kept of those two cycles ago
      for (int stage = 0; stage < 2; stage++) begin
        slots = (stage == 0) ? rank_s1 : {{SLOT_W{1'b0}}, top_s2};
        cand = (stage == 0) ? vis_s1 : (vis_s2 & ~g2_hot);
        slot_num = (stage == 0) ? 3'd3 : 3'd2;
        kept = {N{1'b0}};
        kept_num = 3'd0;
        cand_num = 3'd0;
        for (int c = 0; c < N; c++) cand_num = cand_num + cand[c];
        for (int k = 0; k < 3; k++) begin
          slot_ch = slots[k*SLOT_W+1+:MCD_CH_W];
          slot_ts = slots[k*SLOT_W+1+MCD_CH_W+:TS_W];
          if (slots[k*SLOT_W]) begin
            kept_num = kept_num + 1'b1;
            assert (k < slot_num);
            assert (slot_ch < N);
            assert (!kept[slot_ch[1:0]]);
            assert (cand[slot_ch[1:0]]);
            assert (slot_ts == prev_ts[slot_ch[1:0]]);
            kept[slot_ch[1:0]] = 1'b1;
          end
          if (k > 0 && slots[k*SLOT_W]) begin
            assert (slots[(k-1)*SLOT_W]);
            assert (older(
                slots[(k-1)*SLOT_W+1+MCD_CH_W+:TS_W],
                slots[(k-1)*SLOT_W+1+:MCD_CH_W],
                slot_ts,
                slot_ch
            ));
          end
        end
        assert (kept_num == ((cand_num > slot_num) ? slot_num : cand_num));
        for (int c = 0; c < N; c++) begin
          if (cand[c] && !kept[c]) begin
            for (int k = 0; k < 3; k++) begin
              if (k < slot_num) begin
                assert (older(slots[k*SLOT_W+1+MCD_CH_W+:TS_W], slots[k*SLOT_W+1+:MCD_CH_W],
                              prev_ts[c], c));
              end
            end
          end
        end
      end
    end
  end

endmodule
