module mcd_sched_merge #(
    parameter integer TS_W = 8,
    parameter integer CH_W = 5
) (
    low_slots,
    high_slots,
    merge_slots
);

  input wire [2*(1+CH_W+TS_W)-1:0] low_slots;
  input wire [2*(1+CH_W+TS_W)-1:0] high_slots;
  output wire [2*(1+CH_W+TS_W)-1:0] merge_slots;

  localparam integer SLOT_W = 1 + CH_W + TS_W;

  wire [SLOT_W-1:0] low_first = low_slots[0+:SLOT_W];
  wire [SLOT_W-1:0] low_second = low_slots[SLOT_W+:SLOT_W];
  wire [SLOT_W-1:0] high_first = high_slots[0+:SLOT_W];
  wire [SLOT_W-1:0] high_second = high_slots[SLOT_W+:SLOT_W];

  // low side holds the lower channels, so it wins a tie
  function ahead;
    input low_vld;
    input [TS_W-1:0] low_ts;
    input high_vld;
    input [TS_W-1:0] high_ts;
    reg [TS_W-1:0] diff;
    begin
      diff  = high_ts - low_ts;
      ahead = low_vld && (!high_vld || !diff[TS_W-1]);
    end
  endfunction

  wire low_wins = ahead(
      low_first[0], low_first[SLOT_W-1-:TS_W], high_first[0], high_first[SLOT_W-1-:TS_W]
  );
  wire low_second_wins = ahead(
      low_second[0], low_second[SLOT_W-1-:TS_W], high_first[0], high_first[SLOT_W-1-:TS_W]
  );
  wire low_first_over_second = ahead(
      low_first[0], low_first[SLOT_W-1-:TS_W], high_second[0], high_second[SLOT_W-1-:TS_W]
  );

  assign merge_slots[0+:SLOT_W] = low_wins ? low_first : high_first;
  assign merge_slots[SLOT_W+:SLOT_W] = low_wins ?
      (low_second_wins ? low_second : high_first) :
      (low_first_over_second ? low_first : high_second);

endmodule
