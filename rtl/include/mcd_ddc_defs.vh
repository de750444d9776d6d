// tuner and input widths

// input correction
localparam integer MCD_IN_DIFF_W = 17;
localparam integer MCD_IN_SUM_W = 36;
localparam integer MCD_IN_SUM_SHIFT = 15;
localparam [MCD_IN_COEF_W-1:0] MCD_IN_GAIN_ONE = 16'h4000;

// nco, the table word holds the entries k and 127 - k
localparam integer MCD_DDC_PHASE_W = 32;
localparam integer MCD_DDC_USED_W = 17;
localparam integer MCD_DDC_ADDR_W = 7;
localparam integer MCD_DDC_ROM_AW = 6;
localparam integer MCD_DDC_ROM_DW = 15;
localparam integer MCD_DDC_FRAC_W = 8;
localparam integer MCD_DDC_OFFSET_W = 9;
localparam integer MCD_DDC_TAYLOR_K_W = 10;
localparam integer MCD_DDC_TAYLOR_SHIFT = 10;
localparam integer MCD_DDC_DELTA_W = 9;
localparam integer MCD_DDC_SLOPE_LSB = 7;
localparam integer MCD_DDC_SLOPE_W = 8;
localparam integer MCD_DDC_CORR_W = 17;
localparam integer MCD_DDC_CORR_SHIFT = 8;
localparam integer MCD_DDC_NCO_W = 16;

// mixer
localparam integer MCD_DDC_PROD_W = 33;
localparam integer MCD_DDC_MIX_SHIFT = 15;
localparam integer MCD_DDC_MIX_W = 17;

// cic, stage j keeps bits [MCD_DDC_CIC_W-1:MCD_DDC_PRUNE_j]
localparam integer MCD_DDC_CIC_W = 47;
localparam integer MCD_DDC_SHIFT_W = 5;
localparam integer MCD_DDC_CIC_OUT_LSB = 29;
localparam integer MCD_DDC_PRUNE_1 = 0;
localparam integer MCD_DDC_PRUNE_2 = 6;
localparam integer MCD_DDC_PRUNE_3 = 12;
localparam integer MCD_DDC_PRUNE_4 = 16;
localparam integer MCD_DDC_PRUNE_5 = 21;
localparam integer MCD_DDC_PRUNE_6 = 23;
localparam integer MCD_DDC_PRUNE_7 = 24;
localparam integer MCD_DDC_PRUNE_8 = 25;
localparam integer MCD_DDC_PRUNE_9 = 26;
localparam integer MCD_DDC_PRUNE_10 = 26;

// latencies in cycles
localparam integer MCD_DDC_NCO_LATENCY = 3;
localparam integer MCD_DDC_MIX_LATENCY = 3;
localparam integer MCD_DDC_CIC_LATENCY = 8;
localparam integer MCD_DDC_LATENCY = 15;

// residual gain
localparam integer MCD_DDC_GAIN_W = 18;
localparam integer MCD_DDC_GAIN_FRAC = 17;
localparam integer MCD_DDC_GAIN_LATENCY = 4;
localparam [MCD_CIC_R_W-1:0] MCD_DDC_R_RESET = 7'd2;
