// agc and equalizer constants

// agc gain word: exponent [18:15], mantissa fraction [14:0]
localparam integer MCD_EQ_XW = 16;
localparam integer MCD_EQ_GAIN_W = 19;
localparam integer MCD_EQ_GAIN_FRAC = 15;
localparam integer MCD_EQ_GAIN_EXP_W = 4;
localparam integer MCD_EQ_AGC_SHIFT = 19;
localparam [MCD_EQ_GAIN_W-1:0] MCD_EQ_GAIN_INIT = 19'h20000;
localparam [MCD_EQ_GAIN_W-1:0] MCD_EQ_GAIN_MAX = 19'h7FFFF;
localparam integer MCD_EQ_DET_W = 17;
localparam integer MCD_EQ_AGC_ERR_W = 18;

// fse
localparam integer MCD_EQ_TAPS = 11;
localparam integer MCD_EQ_REF_TAP = 4;
localparam integer MCD_EQ_LINE = 18;
localparam integer MCD_EQ_REG_OFFSET = 8;
localparam integer MCD_EQ_TAP_W = 24;
localparam integer MCD_EQ_TAP_USE_W = 16;
localparam integer MCD_EQ_TAP_FRAC = 14;
localparam [MCD_EQ_TAP_W-1:0] MCD_EQ_TAP_ONE = 24'h40_0000;

// adaptation
localparam integer MCD_EQ_ERR_W = 16;
localparam integer MCD_EQ_REF_LOG2 = 13;
localparam integer MCD_EQ_STEP_BIAS = 4;
localparam integer MCD_EQ_SLOTS = 4;
localparam integer MCD_EQ_SLOT_W = 2;

// counters and pipeline
localparam integer MCD_EQ_AGE_W = 11;
localparam integer MCD_EQ_HOLD_MAX_LOG2 = 10;
localparam integer MCD_EQ_HOLD_RATE_OFFSET = 2;
localparam integer MCD_EQ_LATENCY = 13;
localparam integer MCD_EQ_GROUP_DELAY = 4;

// active configuration word per channel
localparam integer MCD_EQ_CFG_TARGET_LSB = 0;
localparam integer MCD_EQ_CFG_RATE_LSB = 16;
localparam integer MCD_EQ_CFG_CMA_LSB = 20;
localparam integer MCD_EQ_CFG_LMS_LSB = 24;
localparam integer MCD_EQ_CFG_FREEZE = 28;
localparam integer MCD_EQ_CFG_W = 29;
localparam integer MCD_EQ_STEP_W = 4;
localparam integer MCD_EQ_SHIFT_W = 5;

// context words
localparam integer MCD_EQ_GCTX_W = 38;
localparam integer MCD_EQ_FB_W = 45;
localparam integer MCD_EQ_FB_TAG_LSB = 37;
localparam integer MCD_EQ_FB_TRACK = 36;
localparam integer MCD_EQ_GRAD_W = 35;
