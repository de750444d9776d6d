// tuner and input widths

// input correction
localparam integer MCD_IN_COEF_W = 16;
localparam integer MCD_IN_DIFF_W = 17;
localparam integer MCD_IN_SUM_W = 36;
localparam integer MCD_IN_SUM_SHIFT = 15;
localparam [15:0] MCD_IN_GAIN_ONE = 16'h4000;

// nco
localparam integer MCD_DDC_PHASE_W = 32;
localparam integer MCD_DDC_ROM_AW = 8;
localparam integer MCD_DDC_ROM_DW = 17;
localparam integer MCD_DDC_FRAC_W = 12;
localparam integer MCD_DDC_FRAC_LSB = 10;
localparam integer MCD_DDC_OFFSET_W = 13;
localparam integer MCD_DDC_TAYLOR_K = 3217;
localparam integer MCD_DDC_TAYLOR_SHIFT = 8;
localparam integer MCD_DDC_DELTA_W = 17;
localparam integer MCD_DDC_SLOPE_LSB = 6;
localparam integer MCD_DDC_SLOPE_W = 11;
localparam integer MCD_DDC_CORR_W = 29;
localparam integer MCD_DDC_CORR_SHIFT = 18;
localparam integer MCD_DDC_NCO_W = 18;

// mixer
localparam integer MCD_DDC_PROD_W = 36;
localparam integer MCD_DDC_MIX_SHIFT = 16;

// cic, stage j keeps bits [MCD_DDC_CIC_W-1:MCD_DDC_PRUNE_j]
localparam integer MCD_DDC_CIC_W = 48;
localparam integer MCD_DDC_SHIFT_W = 5;
localparam integer MCD_DDC_CIC_OUT_LSB = 30;
localparam integer MCD_DDC_PRUNE_1 = 1;
localparam integer MCD_DDC_PRUNE_2 = 7;
localparam integer MCD_DDC_PRUNE_3 = 13;
localparam integer MCD_DDC_PRUNE_4 = 17;
localparam integer MCD_DDC_PRUNE_5 = 22;
localparam integer MCD_DDC_PRUNE_6 = 24;
localparam integer MCD_DDC_PRUNE_7 = 25;
localparam integer MCD_DDC_PRUNE_8 = 26;
localparam integer MCD_DDC_PRUNE_9 = 27;
localparam integer MCD_DDC_PRUNE_10 = 27;

// latencies in cycles
localparam integer MCD_DDC_NCO_LATENCY = 3;
localparam integer MCD_DDC_MIX_LATENCY = 3;
localparam integer MCD_DDC_CIC_LATENCY = 12;
localparam integer MCD_DDC_LATENCY = 19;

// residual gain
localparam integer MCD_DDC_GAIN_W = 18;
localparam integer MCD_DDC_GAIN_FRAC = 17;
localparam integer MCD_DDC_GAIN_LATENCY = 4;
localparam [MCD_CIC_R_W-1:0] MCD_DDC_R_RESET = 7'd2;
