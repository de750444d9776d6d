module mcd_sched_arb #(
    parameter integer NUM_CHANNELS = 8,
    parameter integer TS_W = 8,
    parameter integer CH_W = 5
) (
    clk,
    rst_n,
    arb_head_vld,
    arb_head_ts,
    arb_last_grant,
    arb_hold_now,
    arb_hold_ahead,
    arb_ts_now,
    arb_grant_vld,
    arb_grant_ch,
    arb_grant
);

  `include "mcd_defs.vh"
  `include "mcd_sched_defs.vh"

  input wire clk;
  input wire rst_n;

  // channel state in the current cycle
  input wire [NUM_CHANNELS-1:0] arb_head_vld;
  input wire [NUM_CHANNELS*TS_W-1:0] arb_head_ts;
  input wire [NUM_CHANNELS-1:0] arb_last_grant;
  input wire [NUM_CHANNELS-1:0] arb_hold_now;
  input wire [NUM_CHANNELS-1:0] arb_hold_ahead;
  input wire [TS_W-1:0] arb_ts_now;

  // grant of this lane in the current cycle
  output reg arb_grant_vld;
  output reg [CH_W-1:0] arb_grant_ch;
  output wire [NUM_CHANNELS-1:0] arb_grant;

  localparam integer N = NUM_CHANNELS;
  localparam integer SLOT_W = 1 + CH_W + TS_W;
  localparam integer GROUPS = (N + MCD_SCHED_GROUP - 1) / MCD_SCHED_GROUP;
  localparam integer LEAVES = (GROUPS <= 1) ? 1 : (1 << $clog2(GROUPS));
  localparam integer PAD_N = GROUPS * MCD_SCHED_GROUP;
  localparam integer KEEP = MCD_SCHED_GROUP_KEEP;
  localparam [TS_W-1:0] TREE_LAT = MCD_SCHED_TREE_LAT[TS_W-1:0];

  // eligibility now and visibility to the ranking
  wire [N-1:0] arb_elig_s0 = arb_head_vld & ~arb_last_grant & ~arb_hold_now;
  wire [N-1:0] arb_vis_s0 = arb_head_vld & ~arb_hold_ahead;

  wire [PAD_N-1:0] arb_vis_pad = {{(PAD_N - N) {1'b0}}, arb_vis_s0};
  wire [PAD_N*TS_W-1:0] arb_ts_pad = {{((PAD_N - N) * TS_W) {1'b0}}, arb_head_ts};

  // grants of the last two cycles
  reg arb_g1_vld;
  reg [CH_W-1:0] arb_g1_ch;
  reg arb_g2_vld;
  reg [CH_W-1:0] arb_g2_ch;
  reg [N-1:0] arb_vis_s1;
  reg [N-1:0] arb_vis_s2;

  // stage 1, rank within groups of four
  wire [GROUPS*KEEP*SLOT_W-1:0] arb_rank_s0;
  reg [GROUPS*KEEP*SLOT_W-1:0] arb_rank_s1;

  genvar g;
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_rank
      mcd_sched_rank4 #(
          .TS_W(TS_W),
          .CH_W(CH_W),
          .BASE(g * MCD_SCHED_GROUP)
      ) u_rank (
          .head_vld(arb_vis_pad[g*MCD_SCHED_GROUP+:MCD_SCHED_GROUP]),
          .head_ts(arb_ts_pad[g*MCD_SCHED_GROUP*TS_W+:MCD_SCHED_GROUP*TS_W]),
          .rank_slots(arb_rank_s0[g*KEEP*SLOT_W+:KEEP*SLOT_W])
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_rank_s1 <= {GROUPS * KEEP * SLOT_W{1'b0}};
    end else begin
      arb_rank_s1 <= arb_rank_s0;
    end
  end

  // stage 2, drop the grant made while ranking, merge the groups
  wire [(2*LEAVES-1)*2*SLOT_W-1:0] arb_node;

  generate
    for (g = 0; g < LEAVES; g = g + 1) begin : g_leaf
      if (g < GROUPS) begin : g_used
        wire [SLOT_W-1:0] first = arb_rank_s1[(g*KEEP+0)*SLOT_W+:SLOT_W];
        wire [SLOT_W-1:0] second = arb_rank_s1[(g*KEEP+1)*SLOT_W+:SLOT_W];
        wire [SLOT_W-1:0] third = arb_rank_s1[(g*KEEP+2)*SLOT_W+:SLOT_W];
        wire first_gone = arb_g1_vld && (first[CH_W:1] == arb_g1_ch);
        wire second_gone = arb_g1_vld && (second[CH_W:1] == arb_g1_ch);
        assign arb_node[(LEAVES+g-1)*2*SLOT_W+:2*SLOT_W] =
            first_gone ? {third, second} : (second_gone ? {third, first} : {second, first});
      end else begin : g_empty
        assign arb_node[(LEAVES+g-1)*2*SLOT_W+:2*SLOT_W] = {2 * SLOT_W{1'b0}};
      end
    end

    for (g = 1; g < LEAVES; g = g + 1) begin : g_merge
      mcd_sched_merge #(
          .TS_W(TS_W),
          .CH_W(CH_W)
      ) u_merge (
          .low_slots  (arb_node[(2*g-1)*2*SLOT_W+:2*SLOT_W]),
          .high_slots (arb_node[(2*g)*2*SLOT_W+:2*SLOT_W]),
          .merge_slots(arb_node[(g-1)*2*SLOT_W+:2*SLOT_W])
      );
    end
  endgenerate

  reg [2*SLOT_W-1:0] arb_top_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_top_s2 <= {2 * SLOT_W{1'b0}};
    end else begin
      arb_top_s2 <= arb_node[0+:2*SLOT_W];
    end
  end

  // final select
  wire [SLOT_W-1:0] arb_top_first = arb_top_s2[0+:SLOT_W];
  wire [SLOT_W-1:0] arb_top_second = arb_top_s2[SLOT_W+:SLOT_W];
  wire arb_first_gone = arb_g1_vld && (arb_top_first[CH_W:1] == arb_g1_ch);
  wire [SLOT_W-1:0] arb_b_slot = arb_first_gone ? arb_top_second : arb_top_first;

  // channel granted two cycles ago, with its current head
  reg arb_c_elig;
  reg [TS_W-1:0] arb_c_ts;
  wire arb_c_vld = arb_g2_vld && arb_c_elig;

  // heads the ranking did not see, arrived in cycle s or s + 1
  wire [TS_W-1:0] arb_ts_s = arb_ts_now - TREE_LAT;
  reg [N-1:0] arb_new_set;
  reg [N-1:0] arb_new_early;
  reg arb_fa_vld;
  reg [CH_W-1:0] arb_fa_ch;
  reg arb_fb_vld;
  reg [CH_W-1:0] arb_fb_ch;
  reg [TS_W-1:0] arb_fb_ts;
  integer c;

  always @(*) begin
    arb_c_elig = 1'b0;
    arb_c_ts = {TS_W{1'b0}};
    arb_new_set = arb_elig_s0 & ~arb_vis_s2;
    for (c = 0; c < N; c = c + 1) begin
      if (c[CH_W-1:0] == arb_g2_ch) begin
        arb_c_elig = arb_elig_s0[c];
        arb_c_ts = arb_head_ts[c*TS_W+:TS_W];
        arb_new_set[c] = arb_new_set[c] && !arb_g2_vld;
      end
    end
    for (c = 0; c < N; c = c + 1) begin
      arb_new_early[c] = arb_new_set[c] && (arb_head_ts[c*TS_W+:TS_W] == arb_ts_s);
    end

    arb_fa_vld = 1'b0;
    arb_fa_ch  = {CH_W{1'b0}};
    arb_fb_vld = 1'b0;
    arb_fb_ch  = {CH_W{1'b0}};
    arb_fb_ts  = {TS_W{1'b0}};
    for (c = N - 1; c >= 0; c = c - 1) begin
      if (arb_new_early[c]) begin
        arb_fa_vld = 1'b1;
        arb_fa_ch  = c[CH_W-1:0];
      end
      if (arb_new_set[c] && !arb_new_early[c]) begin
        arb_fb_vld = 1'b1;
        arb_fb_ch  = c[CH_W-1:0];
        arb_fb_ts  = arb_head_ts[c*TS_W+:TS_W];
      end
    end
  end

  // oldest of the ranked pair and the new heads
  wire arb_old_vld = arb_b_slot[0] || arb_fa_vld || arb_fb_vld;
  wire [CH_W-1:0] arb_old_ch = arb_b_slot[0] ? arb_b_slot[CH_W:1] : (arb_fa_vld ? arb_fa_ch : arb_fb_ch);
  wire [TS_W-1:0] arb_old_ts = arb_b_slot[0] ? arb_b_slot[SLOT_W-1-:TS_W] :
      (arb_fa_vld ? arb_ts_s : arb_fb_ts);

  wire [TS_W-1:0] arb_c_diff = arb_c_ts - arb_old_ts;
  wire arb_c_wins = arb_c_vld && (!arb_old_vld || (arb_c_diff[TS_W-1]) ||
      ((arb_c_diff == {TS_W{1'b0}}) && (arb_g2_ch < arb_old_ch)));

  always @(*) begin
    arb_grant_vld = arb_c_vld || arb_old_vld;
    arb_grant_ch  = arb_c_wins ? arb_g2_ch : arb_old_ch;
  end

  genvar k;
  generate
    for (k = 0; k < N; k = k + 1) begin : g_onehot
      assign arb_grant[k] = arb_grant_vld && (arb_grant_ch == k);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_g1_vld <= 1'b0;
      arb_g1_ch  <= {CH_W{1'b0}};
      arb_g2_vld <= 1'b0;
      arb_g2_ch  <= {CH_W{1'b0}};
      arb_vis_s1 <= {N{1'b0}};
      arb_vis_s2 <= {N{1'b0}};
    end else begin
      arb_g1_vld <= arb_grant_vld;
      arb_g1_ch  <= arb_grant_ch;
      arb_g2_vld <= arb_g1_vld;
      arb_g2_ch  <= arb_g1_ch;
      arb_vis_s1 <= arb_vis_s0;
      arb_vis_s2 <= arb_vis_s1;
    end
  end

endmodule
