module mcd_car_sync (
    clk,
    sync_hist_s6,
    sync_word_s6,
    sync_mod_s6,
    sync_index_s7,
    sync_full_s7,
    sync_find_s7,
    sync_rot_s7
);

  `include "mcd_defs.vh"
  `include "mcd_car_defs.vh"

  input wire clk;

  // history and settings of the symbol, cycle 6
  input wire [CAR_SYNC_HIST_W-1:0] sync_hist_s6;
  input wire [CAR_SYNC_WORD_W-1:0] sync_word_s6;
  input wire [MCD_MOD_W-1:0] sync_mod_s6;

  // decision index and gate of the symbol, cycle 7
  input wire [CAR_INDEX_W-1:0] sync_index_s7;
  input wire sync_full_s7;

  output wire sync_find_s7;
  output reg [CAR_INDEX_W-1:0] sync_rot_s7;

  localparam integer ENTRY_W = CAR_INDEX_W;
  localparam integer ROTATIONS = 8;

  // index of the point sent for bit value 1
  reg [ENTRY_W-1:0] sync_half_s6;
  reg [ENTRY_W-1:0] sync_mask_s6;

  always @(*) begin
    case (sync_mod_s6)
      MCD_MOD_BPSK: begin
        sync_half_s6 = 3'd1;
        sync_mask_s6 = 3'd1;
      end
      MCD_MOD_QPSK: begin
        sync_half_s6 = 3'd2;
        sync_mask_s6 = 3'd3;
      end
      default: begin
        sync_half_s6 = 3'd4;
        sync_mask_s6 = 3'd7;
      end
    endcase
  end

  // older 31 entries under every rotation, entry j of the last symbol meets bit j + 1
  reg [ROTATIONS-1:0] sync_old_s6;
  reg [ENTRY_W-1:0] sync_expect;
  integer rot;
  integer entry;

  always @(*) begin
    for (rot = 0; rot < ROTATIONS; rot = rot + 1) begin
      sync_old_s6[rot] = (rot[ENTRY_W-1:0] & ~sync_mask_s6) == {ENTRY_W{1'b0}};
      for (entry = 0; entry < 31; entry = entry + 1) begin
        sync_expect = (rot[ENTRY_W-1:0] + (sync_word_s6[entry+1] ? sync_half_s6 : 3'd0)) &
            sync_mask_s6;
        if (sync_hist_s6[entry*ENTRY_W+:ENTRY_W] != sync_expect) begin
          sync_old_s6[rot] = 1'b0;
        end
      end
    end
  end

  reg [ROTATIONS-1:0] sync_old_s7;
  reg [ENTRY_W-1:0] sync_half_s7;
  reg [ENTRY_W-1:0] sync_mask_s7;
  reg sync_first_s7;

  always @(posedge clk) begin
    sync_old_s7   <= sync_old_s6;
    sync_half_s7  <= sync_half_s6;
    sync_mask_s7  <= sync_mask_s6;
    sync_first_s7 <= sync_word_s6[0];
  end

  // newest entry and the rotation found
  reg [ROTATIONS-1:0] sync_match_s7;
  reg [  ENTRY_W-1:0] sync_new_expect;

  always @(*) begin
    sync_rot_s7 = 3'd0;
    for (rot = 0; rot < ROTATIONS; rot = rot + 1) begin
      sync_new_expect = (rot[ENTRY_W-1:0] + (sync_first_s7 ? sync_half_s7 : 3'd0)) & sync_mask_s7;
      sync_match_s7[rot] = sync_full_s7 && sync_old_s7[rot] && (sync_index_s7 == sync_new_expect);
      if (sync_match_s7[rot]) begin
        sync_rot_s7 = rot[ENTRY_W-1:0];
      end
    end
  end

  assign sync_find_s7 = |sync_match_s7;

endmodule
