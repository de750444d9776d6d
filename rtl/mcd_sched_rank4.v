module mcd_sched_rank4 #(
    parameter integer TS_W = 8,
    parameter integer CH_W = 5,
    parameter integer BASE = 0
) (
    head_vld,
    head_ts,
    rank_slots
);

  `include "mcd_defs.vh"
  `include "mcd_sched_defs.vh"

  input wire [MCD_SCHED_GROUP-1:0] head_vld;
  input wire [MCD_SCHED_GROUP*TS_W-1:0] head_ts;
  output wire [MCD_SCHED_GROUP_KEEP*(1+CH_W+TS_W)-1:0] rank_slots;

  localparam integer SLOT_W = 1 + CH_W + TS_W;
  localparam integer IN_NUM = 4;
  localparam integer KEEP = 3;
  localparam [CH_W-1:0] BASE_CH = BASE[CH_W-1:0];

  // entry i ranks ahead of entry j (i < j wins a tie)
  reg [IN_NUM*IN_NUM-1:0] ahead;
  reg [1:0] rank[0:IN_NUM-1];
  reg [SLOT_W-1:0] slot[0:KEEP-1];
  reg [TS_W-1:0] diff;
  reg [CH_W-1:0] ch_num;
  integer i;
  integer j;
  integer r;

  always @(*) begin
    ahead  = {IN_NUM * IN_NUM{1'b0}};
    ch_num = {CH_W{1'b0}};
    diff   = {TS_W{1'b0}};
    for (i = 0; i < IN_NUM; i = i + 1) begin
      for (j = i + 1; j < IN_NUM; j = j + 1) begin
        diff = head_ts[j*TS_W+:TS_W] - head_ts[i*TS_W+:TS_W];
        ahead[i*IN_NUM+j] = head_vld[i] && (!head_vld[j] || !diff[TS_W-1]);
        ahead[j*IN_NUM+i] = head_vld[j] && !ahead[i*IN_NUM+j];
      end
    end

    for (i = 0; i < IN_NUM; i = i + 1) begin
      rank[i] = 2'd0;
      for (j = 0; j < IN_NUM; j = j + 1) begin
        if (j != i) begin
          rank[i] = rank[i] + {1'b0, ahead[j*IN_NUM+i]};
        end
      end
    end

    for (r = 0; r < KEEP; r = r + 1) begin
      slot[r] = {SLOT_W{1'b0}};
      for (i = 0; i < IN_NUM; i = i + 1) begin
        if (head_vld[i] && (rank[i] == r[1:0])) begin
          ch_num  = BASE_CH + i[CH_W-1:0];
          slot[r] = {head_ts[i*TS_W+:TS_W], ch_num, 1'b1};
        end
      end
    end
  end

  genvar k;
  generate
    for (k = 0; k < KEEP; k = k + 1) begin : g_out
      assign rank_slots[k*SLOT_W+:SLOT_W] = slot[k];
    end
  endgenerate

endmodule
