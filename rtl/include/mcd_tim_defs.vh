// timing recovery widths and constants

// position nco, q3.24 signed
localparam integer MCD_TIM_POS_W = 28;
localparam integer MCD_TIM_POS_FRAC = 24;
localparam integer MCD_TIM_MU_W = 12;
localparam integer MCD_TIM_TAG_W = 2;

// steps, q2.24 for the nco and q2.30 in the loop
localparam integer MCD_TIM_STEP_W = 26;
localparam integer MCD_TIM_INT_W = 32;
localparam integer MCD_TIM_LOOP_SHIFT = 6;
localparam integer MCD_TIM_NOM24_SHIFT = 7;
localparam integer MCD_TIM_NOM30_SHIFT = 13;

// farrow arithmetic, products drop their low bits before the sums
localparam integer MCD_TIM_SUM_FRAC = 7;
localparam integer MCD_TIM_PROD_DROP = 6;
localparam integer MCD_TIM_SUM_W = 30;
localparam integer MCD_TIM_D_W = 20;

// error normalization and loop filter
localparam integer MCD_TIM_PW_W = 28;
localparam integer MCD_TIM_SQ_DROP = 4;
localparam integer MCD_TIM_PW_FLOOR_EXP = 10;
localparam integer MCD_TIM_PW_SHIFT_FAST = 2;
localparam integer MCD_TIM_PW_SHIFT_SLOW = 5;
localparam integer MCD_TIM_EXP_W = 5;
localparam integer MCD_TIM_RECIP_W = 15;
localparam integer MCD_TIM_MS_SHIFT_BASE = 8;
localparam integer MCD_TIM_MS_W = 20;
localparam integer MCD_TIM_EP_W = 31;
localparam integer MCD_TIM_CNT_W = 10;
localparam integer MCD_TIM_SETTLE = 16;
localparam integer MCD_TIM_ACQ_SYMBOLS = 512;
localparam integer MCD_TIM_CODE_W = 4;

// recip table r[j] = round(2^20 / (33 + 2j)), entry j at bits [15j +: 15]
localparam [16*MCD_TIM_RECIP_W-1:0] MCD_TIM_RECIP_TABLE = {
  15'd16644, 15'd17190, 15'd17772, 15'd18396, 15'd19065, 15'd19784, 15'd20560, 15'd21400,
  15'd22310, 15'd23302, 15'd24385, 15'd25575, 15'd26887, 15'd28340, 15'd29959, 15'd31775
};

// pipeline
localparam integer MCD_TIM_LATENCY = 6;
localparam integer MCD_TIM_LOOP_CYCLES = 8;
