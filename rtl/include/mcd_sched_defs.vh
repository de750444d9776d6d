// scheduler widths and limits

// arrival time, compared modulo 2^MCD_SCHED_TS_W
localparam integer MCD_SCHED_TS_W = 8;

// stored payload: header bits [7:0] and the sample
localparam integer MCD_SCHED_HDR_KEEP = 8;
localparam integer MCD_SCHED_PAY_W = MCD_SCHED_HDR_KEEP + 2 * MCD_SW;

// holdoff history in cycles, rule 2 window is 8 cycles
localparam integer MCD_SCHED_HIST = 7;
localparam integer MCD_SCHED_HIST_CNT_W = 3;

// ranking groups and pipeline
localparam integer MCD_SCHED_GROUP = 4;
localparam integer MCD_SCHED_GROUP_KEEP = 3;
localparam integer MCD_SCHED_TREE_LAT = 2;
localparam integer MCD_SCHED_OUT_LAT = 2;
