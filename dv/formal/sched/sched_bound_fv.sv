module sched_bound_fv (
    input wire clk,
    input wire [3:0] in_vld,
    input wire [3:0] in_tok,
    input wire [11:0] in_hold_w
);

  `include "mcd_defs.vh"

  localparam integer N = 4;
  localparam integer DEPTH = 8;
  localparam integer AW = 3;
  localparam integer TS_W = 8;
  localparam integer HOLD_SPAN = 8;

  // a head that turns eligible is granted after at most one grant of every
  // older entry, and an entry waits at most this long
  localparam integer ELIG_BOUND = (N - 1) * DEPTH;
  localparam integer AGE_BOUND = 1 + HOLD_SPAN * (DEPTH - 1) + (HOLD_SPAN - 1) + ELIG_BOUND;

  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  // any offer, token and w
  wire [N-1:0] ddc_vld = in_vld & {N{rst_n}};
  reg [N*MCD_HDR_W-1:0] ddc_hdr;
  integer c;
  integer d;
  integer k;
  integer j;

  always @(*) begin
    for (c = 0; c < N; c = c + 1) begin
      ddc_hdr[c*MCD_HDR_W+:MCD_HDR_W] = {c[MCD_CH_W-1:0], 4'd0, 3'b000, in_tok[c]};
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

  // age and position of every entry, by channel and buffer slot
  reg [TS_W-1:0] age[0:N*DEPTH-1];
  reg [AW-1:0] pos[0:N*DEPTH-1];
  reg [N*DEPTH-1:0] present;
  reg [N-1:0] head_age_set;
  reg [TS_W-1:0] head_age[0:N-1];

  // cycles until the holdoff lets a channel go, if it is not granted before
  reg [2:0] hold_left[0:N-1];
  reg [6:0] hist_ahead;
  reg [2:0] grants_ahead;
  reg [2:0] w_eff;
  reg [N-1:0] elig;

  // entries of other channels ranked ahead of each entry
  reg [4:0] ahead[0:N*DEPTH-1];
  reg [4:0] head_ahead[0:N-1];

  always @(*) begin
    for (c = 0; c < N; c = c + 1) begin
      head_age[c]   = {TS_W{1'b0}};
      head_ahead[c] = 5'd0;
      for (k = 0; k < DEPTH; k = k + 1) begin
        age[c*DEPTH+k] = dut.sched_ts_now - dut.sched_ent_ts[c*DEPTH+k];
        pos[c*DEPTH+k] = k[AW-1:0] - dut.sched_rd_ptr[c];
        present[c*DEPTH+k] = ({1'b0, pos[c*DEPTH+k]} < dut.sched_cnt[c]);
      end

      w_eff = (dut.sched_w_act[c] <= 3'd1) ? 3'd1 : dut.sched_w_act[c];
      hold_left[c] = 3'd7;
      for (d = HOLD_SPAN - 2; d >= 0; d = d - 1) begin
        hist_ahead   = dut.sched_hist[c] << d;
        grants_ahead = 3'd0;
        for (j = 0; j < 7; j = j + 1) grants_ahead = grants_ahead + hist_ahead[j];
        if (!hist_ahead[0] && grants_ahead < w_eff) hold_left[c] = d[2:0];
      end
      elig[c] = (dut.sched_cnt[c] != 0) && (hold_left[c] == 3'd0);
    end

    for (c = 0; c < N; c = c + 1) begin
      for (k = 0; k < DEPTH; k = k + 1) begin
        ahead[c*DEPTH+k] = 5'd0;
        for (d = 0; d < N; d = d + 1) begin
          if (d != c) begin
            for (j = 0; j < DEPTH; j = j + 1) begin
              if (present[d*DEPTH+j] && ((age[d*DEPTH+j] > age[c*DEPTH+k]) ||
                  (age[d*DEPTH+j] == age[c*DEPTH+k] && d < c))) begin
                ahead[c*DEPTH+k] = ahead[c*DEPTH+k] + 1'b1;
              end
            end
          end
        end
        if (k[AW-1:0] == dut.sched_rd_ptr[c]) begin
          head_age[c]   = age[c*DEPTH+k];
          head_ahead[c] = ahead[c*DEPTH+k];
        end
      end
    end
  end

  // consecutive cycles a channel has been eligible and not granted
  reg [5:0] elig_wait[0:N-1];

  always @(posedge clk) begin
    for (c = 0; c < N; c = c + 1) begin
      if (!rst_n || !elig[c] || (grant_vld && grant_ch == c)) begin
        elig_wait[c] <= 6'd0;
      end else begin
        elig_wait[c] <= elig_wait[c] + 1'b1;
      end
    end
  end

  // properties
  always @(posedge clk) begin
    if (rst_n) begin
      for (c = 0; c < N; c = c + 1) begin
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

  // invariants of the arbiter pipeline
  localparam integer SLOT_W = 1 + MCD_CH_W + TS_W;
  wire g1_vld = dut.g_lane[0].u_arb.arb_g1_vld;
  wire [MCD_CH_W-1:0] g1_ch = dut.g_lane[0].u_arb.arb_g1_ch;
  wire g2_vld = dut.g_lane[0].u_arb.arb_g2_vld;
  wire [MCD_CH_W-1:0] g2_ch = dut.g_lane[0].u_arb.arb_g2_ch;
  wire [3*SLOT_W-1:0] rank_s1 = dut.g_lane[0].u_arb.arb_rank_s1;
  wire [2*SLOT_W-1:0] top_s2 = dut.g_lane[0].u_arb.arb_top_s2;

  always @(posedge clk) begin
    if (rst_n) begin
      for (c = 0; c < N; c = c + 1) begin
        assert (dut.sched_hist[c][0] == (g1_vld && g1_ch == c));
        assert (dut.sched_hist[c][1] == (g2_vld && g2_ch == c));
      end
      for (k = 0; k < 3; k = k + 1) begin
        if (rank_s1[k*SLOT_W]) assert (rank_s1[k*SLOT_W+1+:MCD_CH_W] < N);
      end
      for (k = 0; k < 2; k = k + 1) begin
        if (top_s2[k*SLOT_W]) assert (top_s2[k*SLOT_W+1+:MCD_CH_W] < N);
      end
      // valid slots come first and name different channels
      assert (!rank_s1[SLOT_W] || rank_s1[0]);
      assert (!rank_s1[2*SLOT_W] || rank_s1[SLOT_W]);
      assert (!top_s2[SLOT_W] || top_s2[0]);
      assert (!rank_s1[SLOT_W] || rank_s1[1+:MCD_CH_W] != rank_s1[SLOT_W+1+:MCD_CH_W]);
      assert (!rank_s1[2*SLOT_W] || rank_s1[1+:MCD_CH_W] != rank_s1[2*SLOT_W+1+:MCD_CH_W]);
      assert (!rank_s1[2*SLOT_W] || rank_s1[SLOT_W+1+:MCD_CH_W] != rank_s1[2*SLOT_W+1+:MCD_CH_W]);
      assert (!top_s2[SLOT_W] || top_s2[1+:MCD_CH_W] != top_s2[SLOT_W+1+:MCD_CH_W]);
      assert (!g1_vld || g1_ch < N);
      assert (!(g1_vld && g2_vld && g1_ch == g2_ch));
      assert (!g2_vld || g2_ch < N);
    end
  end

  // the ranked slots hold the oldest heads visible one and two cycles ago,
  // in order, without the channel granted two cycles ago
  wire [N-1:0] vis_s1 = dut.g_lane[0].u_arb.arb_vis_s1;
  wire [N-1:0] vis_s2 = dut.g_lane[0].u_arb.arb_vis_s2;
  reg [N-1:0] in_rank;
  reg [N-1:0] in_top;
  reg [N-1:0] g1_hot;
  reg [N-1:0] g2_hot;
  reg [2:0] rank_num;
  reg [2:0] vis1_num;
  reg [1:0] top_num;
  reg [2:0] vis2_num;
  reg [MCD_CH_W-1:0] slot_ch;
  reg [TS_W-1:0] slot_age;
  reg [TS_W-1:0] next_age;
  reg slot_ok;

  always @(*) begin
    in_rank  = {N{1'b0}};
    in_top   = {N{1'b0}};
    rank_num = 3'd0;
    top_num  = 2'd0;
    vis1_num = 3'd0;
    vis2_num = 3'd0;
    for (c = 0; c < N; c = c + 1) begin
      g1_hot[c] = g1_vld && g1_ch == c;
      g2_hot[c] = g2_vld && g2_ch == c;
      vis1_num  = vis1_num + vis_s1[c];
      vis2_num  = vis2_num + (vis_s2[c] && !g2_hot[c]);
    end
    for (k = 0; k < 3; k = k + 1) begin
      if (rank_s1[k*SLOT_W]) begin
        in_rank[rank_s1[k*SLOT_W+1+:2]] = 1'b1;
        rank_num = rank_num + 1'b1;
      end
    end
    for (k = 0; k < 2; k = k + 1) begin
      if (top_s2[k*SLOT_W]) begin
        in_top[top_s2[k*SLOT_W+1+:2]] = 1'b1;
        top_num = top_num + 1'b1;
      end
    end
  end

  // grants in the five cycles of the holdoff window seen from lag cycles ago
  function [2:0] count_hist;
    input integer ch;
    input integer lag;
    reg [6:0] hist;
    integer m;
    begin
      hist = dut.sched_hist[ch];
      count_hist = 3'd0;
      for (m = 0; m < 5; m = m + 1) count_hist = count_hist + hist[m+lag];
    end
  endfunction

  function [2:0] weff_of;
    input integer ch;
    weff_of = (dut.sched_w_act[ch] <= 3'd1) ? 3'd1 : dut.sched_w_act[ch];
  endfunction

  function [TS_W-1:0] slot_age_of;
    input [SLOT_W-1:0] slot;
    slot_age_of = dut.sched_ts_now - slot[SLOT_W-1-:TS_W];
  endfunction

  function older;
    input [TS_W-1:0] age_a;
    input [MCD_CH_W-1:0] ch_a;
    input [TS_W-1:0] age_b;
    input [MCD_CH_W-1:0] ch_b;
    older = (age_a > age_b) || (age_a == age_b && ch_a < ch_b);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      assert ((in_rank & ~vis_s1) == {N{1'b0}});
      assert ((in_top & ~(vis_s2 & ~g2_hot)) == {N{1'b0}});
      assert (rank_num == ((vis1_num > 3) ? 3'd3 : vis1_num));
      assert (top_num == ((vis2_num > 2) ? 2'd2 : vis2_num[1:0]));
      for (k = 0; k < 3; k = k + 1) begin
        slot_ch = rank_s1[k*SLOT_W+1+:MCD_CH_W];
        // a slot keeps the arrival time of its head unless it was granted since
        if (rank_s1[k*SLOT_W] && !g1_hot[slot_ch[1:0]]) begin
          assert (rank_s1[k*SLOT_W+1+MCD_CH_W+:TS_W] == dut.sched_ent_ts[slot_ch[1:0]*DEPTH+dut.sched_rd_ptr[slot_ch[1:0]]]);
        end
      end
      for (k = 0; k < 2; k = k + 1) begin
        slot_ch = top_s2[k*SLOT_W+1+:MCD_CH_W];
        if (top_s2[k*SLOT_W] && !g1_hot[slot_ch[1:0]]) begin
          assert (top_s2[k*SLOT_W+1+MCD_CH_W+:TS_W] == dut.sched_ent_ts[slot_ch[1:0]*DEPTH+dut.sched_rd_ptr[slot_ch[1:0]]]);
        end
      end
      // visibility one and two cycles ago against the history now
      for (c = 0; c < N; c = c + 1) begin
        if (!g1_hot[c]) begin
          if (vis_s1[c]) assert (dut.sched_cnt[c] != 0 && count_hist(c, 1) < weff_of(c));
          if (!vis_s1[c] && dut.sched_cnt[c] != 0 && count_hist(c, 1) < weff_of(c)) begin
            assert (head_age[c] <= 1);
          end
        end
        if (!g1_hot[c] && !g2_hot[c]) begin
          if (vis_s2[c]) assert (dut.sched_cnt[c] != 0 && count_hist(c, 2) < weff_of(c));
          if (!vis_s2[c] && dut.sched_cnt[c] != 0 && count_hist(c, 2) < weff_of(c)) begin
            assert (head_age[c] <= 2);
          end
        end
      end
      // every visible head left out is younger than the kept ones
      for (c = 0; c < N; c = c + 1) begin
        if (vis_s1[c] && !in_rank[c] && !g1_hot[c] && rank_num == 3'd3) begin
          for (k = 0; k < 3; k = k + 1) begin
            slot_ch = rank_s1[k*SLOT_W+1+:MCD_CH_W];
            if (!g1_hot[slot_ch[1:0]]) begin
              assert (older(head_age[slot_ch[1:0]], slot_ch, head_age[c], c));
            end
          end
        end
        if (vis_s2[c] && !g2_hot[c] && !in_top[c] && !g1_hot[c] && top_num == 2'd2) begin
          for (k = 0; k < 2; k = k + 1) begin
            slot_ch = top_s2[k*SLOT_W+1+:MCD_CH_W];
            if (!g1_hot[slot_ch[1:0]]) begin
              assert (older(head_age[slot_ch[1:0]], slot_ch, head_age[c], c));
            end
          end
        end
      end
      // a head is ranked from the cycle after it arrived
      for (k = 0; k < 3; k = k + 1) begin
        if (rank_s1[k*SLOT_W]) assert (slot_age_of(rank_s1[k*SLOT_W+:SLOT_W]) >= 2);
      end
      for (k = 0; k < 2; k = k + 1) begin
        if (top_s2[k*SLOT_W]) assert (slot_age_of(top_s2[k*SLOT_W+:SLOT_W]) >= 3);
      end

      // kept slots in order
      if (top_s2[SLOT_W]) begin
        assert (older(
            slot_age_of(
                top_s2[0+:SLOT_W]
            ),
            top_s2[1+:MCD_CH_W],
            slot_age_of(
                top_s2[SLOT_W+:SLOT_W]
            ),
            top_s2[SLOT_W+1+:MCD_CH_W]
        ));
      end
      for (k = 0; k < 2; k = k + 1) begin
        if (rank_s1[(k+1)*SLOT_W]) begin
          assert (older(
              slot_age_of(
                  rank_s1[k*SLOT_W+:SLOT_W]
              ),
              rank_s1[k*SLOT_W+1+:MCD_CH_W],
              slot_age_of(
                  rank_s1[(k+1)*SLOT_W+:SLOT_W]
              ),
              rank_s1[(k+1)*SLOT_W+1+:MCD_CH_W]
          ));
        end
      end
    end
  end

  // invariants: every entry's age plus a bound on its remaining wait stays
  // within the age bound, the remaining wait counting eight cycles for each
  // entry ahead in its own buffer, the holdoff left and the entries of other
  // channels ranked ahead of it
  reg [9:0] budget;
  always @(posedge clk) begin
    if (rst_n) begin
      for (c = 0; c < N; c = c + 1) begin
        assert (dut.sched_cnt[c] <= DEPTH);
        assert (dut.sched_wr_ptr[c] == dut.sched_rd_ptr[c] + dut.sched_cnt[c][AW-1:0]);
        assert (elig_wait[c] == 6'd0 || elig[c]);
        if (elig[c]) assert (elig_wait[c] + head_ahead[c] <= ELIG_BOUND);
        for (k = 0; k < DEPTH; k = k + 1) begin
          if (present[c*DEPTH+k]) begin
            budget = age[c*DEPTH+k] + HOLD_SPAN * pos[c*DEPTH+k] + hold_left[c] + ahead[c*DEPTH+k];
            assert (age[c*DEPTH+k] != 0);
            assert (budget <= AGE_BOUND);
          end
          // the next slot holds a younger entry
          if (present[c*DEPTH+k] && present[c*DEPTH+((k+1)%DEPTH)] && pos[c*DEPTH+k] != DEPTH - 1) begin
            assert (age[c*DEPTH+((k+1)%DEPTH)] < age[c*DEPTH+k]);
          end
        end
      end
    end
  end

endmodule
