// timing recovery widths and constants

// position nco, q3.24 signed
localparam integer MCD_TIM_POS_W = 28;
localparam integer MCD_TIM_POS_FRAC = 24;
localparam integer MCD_TIM_MU_W = 10;
localparam integer MCD_TIM_TAG_W = 2;

// steps, q2.24 for the nco and q2.30 in the loop
localparam integer MCD_TIM_STEP_W = 26;
localparam integer MCD_TIM_INT_W = 32;
localparam integer MCD_TIM_LOOP_SHIFT = 6;
// integrator bound (n30 >> 11) + (n30 >> 12)
localparam integer MCD_TIM_INT_CLAMP_SHIFT = 11;
localparam integer MCD_TIM_NOM24_SHIFT = 7;
localparam integer MCD_TIM_NOM30_SHIFT = 13;

// farrow arithmetic, products drop their low bits before the sums
localparam integer MCD_TIM_SUM_FRAC = 7;
localparam integer MCD_TIM_PROD_DROP = 4;
localparam integer MCD_TIM_SUM_W = 30;
localparam integer MCD_TIM_D_W = 22;

// error normalization and loop filter
localparam integer MCD_TIM_PW_W = 28;
localparam integer MCD_TIM_PV_W = 20;
localparam integer MCD_TIM_SQ_DROP = 6;
localparam integer MCD_TIM_PW_FLOOR_EXP = 10;
localparam integer MCD_TIM_PW_SHIFT_FAST = 2;
localparam integer MCD_TIM_PW_SHIFT_SLOW = 7;
localparam integer MCD_TIM_EXP_W = 5;
localparam integer MCD_TIM_RECIP_W = 8;
localparam integer MCD_TIM_RECIP_SCALE = 7;
localparam integer MCD_TIM_MS_SHIFT_BASE = 5;
// 2.5 samples per symbol in q4.16, below which both loop gains are halved
localparam integer MCD_TIM_LOW_SPS = 163840;
localparam integer MCD_TIM_MS_W = 20;
localparam integer MCD_TIM_EP_W = 31;
localparam integer MCD_TIM_CNT_W = 12;
localparam integer MCD_TIM_SETTLE = 16;
localparam integer MCD_TIM_ACQ_SYMBOLS = 512;
localparam integer MCD_TIM_CODE_W = 4;
// 8PSK below roll-off 0.20 raises the tracking code by 2 from on-time strobe
// 2560, where the integrator is loaded with its mean over the 2048 strobes
// before
localparam integer MCD_TIM_NARROW_BELOW = 20;
localparam integer MCD_TIM_FINE_SYMBOLS = 2560;
localparam integer MCD_TIM_FINE_STEP = 2;
localparam integer MCD_TIM_MEAN_LOG = 11;

// recip table r[j] = round(7 * 2^10 / (33 + 2j)), entry j at bits [8j +: 8], used as 2^7 r[j]
localparam [16*MCD_TIM_RECIP_W-1:0] MCD_TIM_RECIP_TABLE = {
  8'd114, 8'd118, 8'd121, 8'd126, 8'd130, 8'd135, 8'd141, 8'd146,
  8'd153, 8'd159, 8'd167, 8'd175, 8'd184, 8'd194, 8'd205, 8'd217
};

// pipeline
localparam integer MCD_TIM_LATENCY = 6;
localparam integer MCD_TIM_LOOP_CYCLES = 8;
