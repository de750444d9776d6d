module mcd_car_sync (
    clk,
    sync_count_s6,
    sync_best_s6,
    sync_word_s6,
    sync_mod_s6,
    sync_thresh_s6,
    sync_full_s6,
    sync_word_lock_s6,
    sync_seen_s6,
    sync_lock_s6,
    sync_prev_vld_s6,
    sync_prev_rot_s6,
    sync_frame_s6,
    sync_hist_s7,
    sync_index_s7,
    sync_rise_s7,
    sync_find_s7,
    sync_rot_s7,
    sync_turn_s7,
    sync_slip_s7,
    sync_hit_s7,
    sync_prev_vld_new_s7,
    sync_prev_rot_new_s7,
    sync_count_new_s9,
    sync_best_new_s9,
    sync_frame_new_s9
);

  `include "mcd_defs.vh"
  `include "mcd_car_defs.vh"

  input wire clk;

  // counts of entries 1 to 31, their largest count and its rotation, cycle 6
  input wire [CAR_SYNC_COUNTS_W-1:0] sync_count_s6;
  input wire [CAR_SYNC_BEST_W-1:0] sync_best_s6;

  // set and state of the channel before the symbol, cycle 6
  input wire [CAR_SYNC_WORD_W-1:0] sync_word_s6;
  input wire [MCD_MOD_W-1:0] sync_mod_s6;
  input wire [CAR_SYNC_T_W-1:0] sync_thresh_s6;
  input wire sync_full_s6;
  input wire sync_word_lock_s6;
  input wire sync_seen_s6;
  input wire sync_lock_s6;
  input wire sync_prev_vld_s6;
  input wire [CAR_INDEX_W-1:0] sync_prev_rot_s6;
  input wire [CAR_FR_W-1:0] sync_frame_s6;

  // history before the symbol, decision index and rising symbol, cycle 7
  input wire [CAR_SYNC_HIST_W-1:0] sync_hist_s7;
  input wire [CAR_INDEX_W-1:0] sync_index_s7;
  input wire sync_rise_s7;

  output wire sync_find_s7;
  output wire [CAR_INDEX_W-1:0] sync_rot_s7;
  output wire sync_turn_s7;
  output wire sync_slip_s7;
  output wire sync_hit_s7;
  output wire sync_prev_vld_new_s7;
  output wire [CAR_INDEX_W-1:0] sync_prev_rot_new_s7;

  // counts for the next symbol and the frame state after the symbol, cycle 9
  output reg [CAR_SYNC_COUNTS_W-1:0] sync_count_new_s9;
  output wire [CAR_SYNC_BEST_W-1:0] sync_best_new_s9;
  output reg [CAR_FR_W-1:0] sync_frame_new_s9;

  localparam integer ENTRY_W = CAR_INDEX_W;
  localparam integer ROTATIONS = 1 << CAR_INDEX_W;
  localparam integer CNT_W = CAR_SYNC_CNT_W;
  localparam integer GROUP = 15;
  localparam integer GROUP_W = 4;

  function [ENTRY_W-1:0] half_of;
    input [MCD_MOD_W-1:0] mode;
    begin
      case (mode)
        MCD_MOD_BPSK: half_of = 3'd1;
        MCD_MOD_QPSK: half_of = 3'd2;
        default: half_of = 3'd4;
      endcase
    end
  endfunction

  function [ENTRY_W-1:0] mask_of;
    input [MCD_MOD_W-1:0] mode;
    begin
      case (mode)
        MCD_MOD_BPSK: mask_of = 3'd1;
        MCD_MOD_QPSK: mask_of = 3'd3;
        default: mask_of = 3'd7;
      endcase
    end
  endfunction

  wire [CNT_W-1:0] sync_max_s6 = sync_best_s6[ENTRY_W+:CNT_W];
  wire [ENTRY_W-1:0] sync_max_rot_s6 = sync_best_s6[ENTRY_W-1:0];

  // frame lock and the window it expects
  wire sync_frame_lock_s6 = sync_frame_s6[CAR_FR_LOCK];
  wire [CAR_FRAME_W-1:0] sync_period_s6 = sync_frame_s6[CAR_FR_PERIOD_LSB+:CAR_FRAME_W];
  wire [CAR_FRAME_W-1:0] sync_dist_s6 = sync_frame_s6[CAR_FR_DIST_LSB+:CAR_FRAME_W];
  wire sync_expected_s6 = sync_frame_lock_s6 && (sync_dist_s6 == sync_period_s6);
  wire sync_last_s6 = sync_dist_s6 == {CAR_FRAME_W{1'b1}};

  // Outcome of a full window for every rotation that entry 0 can take, before
  // the decision is known. The decision selects one in cycle 7, and the rising
  // symbol of the carrier lock, which reads the frame state as clear, only gates
  // the selected outcome. A new frame lock turns the channel only when it
  // repeats the trusted period.
  wire [ENTRY_W-1:0] sync_half_s6 = half_of(sync_mod_s6);
  wire [ENTRY_W-1:0] sync_mask_s6 = mask_of(sync_mod_s6);
  wire [CNT_W:0] sync_max_up_s6 = {1'b0, sync_max_s6} + 1'b1;
  reg [ROTATIONS-1:0] sync_reach_d_s6;
  reg [ROTATIONS*ENTRY_W-1:0] sync_rot_d_s6;
  reg [ROTATIONS-1:0] sync_turn_d_s6;
  reg [ROTATIONS-1:0] sync_slip_d_s6;
  reg [ROTATIONS-1:0] sync_establish_d_s6;
  reg [ENTRY_W-1:0] sync_own_rot;
  reg [CNT_W-1:0] sync_own_count;
  reg [ENTRY_W-1:0] sync_best_rot;
  reg [CNT_W:0] sync_best_count;
  reg sync_same;
  reg sync_nonzero;
  integer own;

  always @(*) begin
    for (own = 0; own < ROTATIONS; own = own + 1) begin
      sync_own_rot   = own[ENTRY_W-1:0];
      sync_own_count = sync_count_s6[own*CNT_W+:CNT_W];
      if (sync_own_count == sync_max_s6) begin
        sync_best_rot   = sync_own_rot;
        sync_best_count = sync_max_up_s6;
      end else if ({1'b0, sync_own_count} + 1'b1 == {1'b0, sync_max_s6}) begin
        sync_best_rot   = (sync_own_rot < sync_max_rot_s6) ? sync_own_rot : sync_max_rot_s6;
        sync_best_count = {1'b0, sync_max_s6};
      end else begin
        sync_best_rot   = sync_max_rot_s6;
        sync_best_count = {1'b0, sync_max_s6};
      end
      sync_reach_d_s6[own] = sync_full_s6 && (sync_best_count >= sync_thresh_s6);
      sync_rot_d_s6[own*ENTRY_W+:ENTRY_W] = sync_best_rot;
      sync_same = sync_prev_vld_s6 && (sync_prev_rot_s6 == sync_best_rot);
      sync_nonzero = sync_best_rot != {ENTRY_W{1'b0}};
      sync_establish_d_s6[own] = sync_reach_d_s6[own] && !sync_frame_lock_s6 && sync_same;
      sync_turn_d_s6[own] = sync_reach_d_s6[own] && sync_nonzero && (sync_frame_lock_s6 ?
          sync_expected_s6 : sync_establish_d_s6[own] && sync_word_lock_s6 &&
          (sync_dist_s6 == sync_period_s6));
      sync_slip_d_s6[own] = sync_turn_d_s6[own] && !sync_seen_s6 && sync_lock_s6 &&
          sync_word_lock_s6;
    end
  end

  reg [ROTATIONS-1:0] sync_reach_d_s7;
  reg [ROTATIONS*ENTRY_W-1:0] sync_rot_d_s7;
  reg [ROTATIONS-1:0] sync_turn_d_s7;
  reg [ROTATIONS-1:0] sync_slip_d_s7;
  reg [ROTATIONS-1:0] sync_establish_d_s7;
  reg sync_prev_vld_s7;
  reg [ENTRY_W-1:0] sync_prev_rot_s7;
  reg sync_frame_lock_s7;
  reg sync_expected_s7;
  reg sync_last_s7;
  reg [CAR_FRAME_W-1:0] sync_period_s7;
  reg [CAR_FRAME_W-1:0] sync_dist_s7;
  reg [CAR_FRAME_MISS_W-1:0] sync_misses_s7;
  reg [CAR_SYNC_WORD_W-1:0] sync_word_s7;
  reg [ENTRY_W-1:0] sync_half_s7;
  reg [ENTRY_W-1:0] sync_mask_s7;

  always @(posedge clk) begin
    sync_reach_d_s7 <= sync_reach_d_s6;
    sync_rot_d_s7 <= sync_rot_d_s6;
    sync_turn_d_s7 <= sync_turn_d_s6;
    sync_slip_d_s7 <= sync_slip_d_s6;
    sync_establish_d_s7 <= sync_establish_d_s6;
    sync_prev_vld_s7 <= sync_prev_vld_s6;
    sync_prev_rot_s7 <= sync_prev_rot_s6;
    sync_frame_lock_s7 <= sync_frame_lock_s6;
    sync_expected_s7 <= sync_expected_s6;
    sync_last_s7 <= sync_last_s6;
    sync_period_s7 <= sync_period_s6;
    sync_dist_s7 <= sync_dist_s6;
    sync_misses_s7 <= sync_frame_s6[CAR_FR_MISS_LSB+:CAR_FRAME_MISS_W];
    sync_word_s7 <= sync_word_s6;
    sync_half_s7 <= sync_half_s6;
    sync_mask_s7 <= sync_mask_s6;
  end

  // outcome of the decision taken, as entry 0 meets bit 0 of the word
  wire [ENTRY_W-1:0] sync_own_rot_s7 = (sync_index_s7 ^
      (sync_word_s7[0] ? sync_half_s7 : {ENTRY_W{1'b0}})) & sync_mask_s7;
  wire sync_reach_s7 = sync_reach_d_s7[sync_own_rot_s7];

  // in frame lock only the expected window is compared
  wire sync_frame_on_s7 = sync_frame_lock_s7 && !sync_rise_s7;
  wire sync_expect_s7 = sync_expected_s7 && !sync_rise_s7;
  wire sync_prev_on_s7 = sync_prev_vld_s7 && !sync_rise_s7;

  assign sync_find_s7 = sync_reach_s7 && (!sync_frame_on_s7 || sync_expect_s7);
  assign sync_rot_s7  = sync_rot_d_s7[sync_own_rot_s7*ENTRY_W+:ENTRY_W];
  assign sync_turn_s7 = sync_turn_d_s7[sync_own_rot_s7] && !sync_rise_s7;
  assign sync_slip_s7 = sync_slip_d_s7[sync_own_rot_s7];
  wire sync_establish_s7 = sync_establish_d_s7[sync_own_rot_s7] && !sync_rise_s7;
  assign sync_hit_s7 = sync_find_s7 && sync_expect_s7;
  assign sync_prev_vld_new_s7 = !sync_frame_on_s7 && !sync_establish_s7 &&
      (sync_find_s7 || (sync_prev_on_s7 && !sync_last_s7));
  assign sync_prev_rot_new_s7 = sync_find_s7 ? sync_rot_s7 : sync_prev_rot_s7;

  // frame state after the symbol; a miss ends the frame lock at the limit
  wire sync_miss_s7 = sync_expect_s7 && !sync_find_s7;
  wire sync_lose_s7 = sync_miss_s7 &&
      (sync_misses_s7 == CAR_FRAME_MISSES[CAR_FRAME_MISS_W-1:0] - 1'b1);
  wire sync_restart_dist_s7 = sync_establish_s7 || sync_expect_s7 ||
      (sync_find_s7 && !sync_frame_on_s7);
  wire [CAR_FR_W-1:0] sync_frame_new_s7;
  assign sync_frame_new_s7[CAR_FR_LOCK] = sync_establish_s7 || (sync_frame_on_s7 && !sync_lose_s7);
  assign sync_frame_new_s7[CAR_FR_PERIOD_LSB+:CAR_FRAME_W] = sync_establish_s7 ? sync_dist_s7 :
      sync_period_s7;
  assign sync_frame_new_s7[CAR_FR_DIST_LSB+:CAR_FRAME_W] = sync_restart_dist_s7 ?
      {{(CAR_FRAME_W - 1) {1'b0}}, 1'b1} : sync_dist_s7 + 1'b1;
  assign sync_frame_new_s7[CAR_FR_MISS_LSB+:CAR_FRAME_MISS_W] =
      (sync_establish_s7 || (sync_expect_s7 && sync_find_s7)) ? {CAR_FRAME_MISS_W{1'b0}} :
      sync_miss_s7 ? sync_misses_s7 + 1'b1 : sync_misses_s7;

  reg [CAR_FR_W-1:0] sync_frame_new_s8;

  always @(posedge clk) begin
    sync_frame_new_s8 <= sync_frame_new_s7;
    sync_frame_new_s9 <= sync_frame_new_s8;
  end

  // Entries 0 to 29 of this symbol become entries 2 to 31 of the next one and
  // meet bits 2 to 31 of the word. They are counted in two groups here.
  reg [ROTATIONS*2*GROUP-1:0] sync_match_s7;
  reg [ENTRY_W-1:0] sync_entry_rot;
  integer entry;
  integer rot;

  always @(*) begin
    for (entry = 0; entry < 2 * GROUP; entry = entry + 1) begin
      sync_entry_rot = (sync_hist_s7[entry*ENTRY_W+:ENTRY_W] ^
          (sync_word_s7[entry+2] ? sync_half_s7 : {ENTRY_W{1'b0}})) & sync_mask_s7;
      for (rot = 0; rot < ROTATIONS; rot = rot + 1) begin
        sync_match_s7[rot*2*GROUP+entry] = sync_entry_rot == rot[ENTRY_W-1:0];
      end
    end
  end

  function [GROUP_W-1:0] count_group;
    input [GROUP-1:0] bits;
    reg [1:0] part0;
    reg [1:0] part1;
    reg [1:0] part2;
    reg [1:0] part3;
    reg [1:0] part4;
    begin
      part0 = {1'b0, bits[0]} + {1'b0, bits[1]} + {1'b0, bits[2]};
      part1 = {1'b0, bits[3]} + {1'b0, bits[4]} + {1'b0, bits[5]};
      part2 = {1'b0, bits[6]} + {1'b0, bits[7]} + {1'b0, bits[8]};
      part3 = {1'b0, bits[9]} + {1'b0, bits[10]} + {1'b0, bits[11]};
      part4 = {1'b0, bits[12]} + {1'b0, bits[13]} + {1'b0, bits[14]};
      count_group = (({2'b0, part0} + {2'b0, part1}) + ({2'b0, part2} + {2'b0, part3})) +
          {2'b0, part4};
    end
  endfunction

  reg [ROTATIONS*GROUP_W-1:0] sync_low_s7;
  reg [ROTATIONS*GROUP_W-1:0] sync_high_s7;

  integer group_rot;

  always @(*) begin
    for (group_rot = 0; group_rot < ROTATIONS; group_rot = group_rot + 1) begin
      sync_low_s7[group_rot*GROUP_W+:GROUP_W] =
          count_group(sync_match_s7[group_rot*2*GROUP+:GROUP]);
      sync_high_s7[group_rot*GROUP_W+:GROUP_W] =
          count_group(sync_match_s7[group_rot*2*GROUP+GROUP+:GROUP]);
    end
  end

  // the decision of this symbol becomes entry 1 and meets bit 1
  wire [ENTRY_W-1:0] sync_index_rot_s7 = (sync_index_s7 ^
      (sync_word_s7[1] ? sync_half_s7 : {ENTRY_W{1'b0}})) & sync_mask_s7;

  reg [ROTATIONS*GROUP_W-1:0] sync_low_s8;
  reg [ROTATIONS*GROUP_W-1:0] sync_high_s8;
  reg [ENTRY_W-1:0] sync_index_rot_s8;

  always @(posedge clk) begin
    sync_low_s8 <= sync_low_s7;
    sync_high_s8 <= sync_high_s7;
    sync_index_rot_s8 <= sync_index_rot_s7;
  end

  integer sum_rot;

  always @(posedge clk) begin
    for (sum_rot = 0; sum_rot < ROTATIONS; sum_rot = sum_rot + 1) begin
      sync_count_new_s9[sum_rot*CNT_W+:CNT_W] <= {1'b0, sync_low_s8[sum_rot*GROUP_W+:GROUP_W]} +
          {1'b0, sync_high_s8[sum_rot*GROUP_W+:GROUP_W]} +
          {{(CNT_W - 1) {1'b0}}, sync_index_rot_s8 == sum_rot[ENTRY_W-1:0]};
    end
  end

  // largest count and the lowest rotation holding it, by a tree in which the
  // lower half wins a tie
  reg [CNT_W-1:0] sync_tree_count[1:2*ROTATIONS-1];
  reg [ENTRY_W-1:0] sync_tree_rot[1:2*ROTATIONS-1];
  integer node;

  always @(*) begin
    for (node = 0; node < ROTATIONS; node = node + 1) begin
      sync_tree_count[ROTATIONS+node] = sync_count_new_s9[node*CNT_W+:CNT_W];
      sync_tree_rot[ROTATIONS+node]   = node[ENTRY_W-1:0];
    end
    for (node = ROTATIONS - 1; node >= 1; node = node - 1) begin
      if (sync_tree_count[2*node] >= sync_tree_count[2*node+1]) begin
        sync_tree_count[node] = sync_tree_count[2*node];
        sync_tree_rot[node]   = sync_tree_rot[2*node];
      end else begin
        sync_tree_count[node] = sync_tree_count[2*node+1];
        sync_tree_rot[node]   = sync_tree_rot[2*node+1];
      end
    end
  end

  assign sync_best_new_s9 = {sync_tree_count[1], sync_tree_rot[1]};

endmodule
