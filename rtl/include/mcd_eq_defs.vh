// agc and equalizer constants

// agc gain word: exponent [18:15], mantissa fraction [14:0]
localparam integer MCD_EQ_XW = 16;
localparam integer MCD_EQ_GAIN_W = 19;
localparam integer MCD_EQ_GAIN_FRAC = 15;
localparam integer MCD_EQ_GAIN_EXP_W = 4;
localparam integer MCD_EQ_MANT_W = 8;
localparam integer MCD_EQ_AGC_SHIFT = 19;
localparam [MCD_EQ_GAIN_W-1:0] MCD_EQ_GAIN_INIT = 19'h20000;
localparam [MCD_EQ_GAIN_W-1:0] MCD_EQ_GAIN_MAX = 19'h7FFFF;
localparam integer MCD_EQ_DET_W = 17;
localparam integer MCD_EQ_AGC_ERR_W = 18;

// fse on the rounded sample v
localparam integer MCD_EQ_VW = 9;
localparam integer MCD_EQ_V_SHIFT = 7;
localparam integer MCD_EQ_TAPS = 11;
localparam integer MCD_EQ_REF_TAP = 4;
localparam integer MCD_EQ_LINE = 18;
localparam integer MCD_EQ_TAP_W = 20;
localparam integer MCD_EQ_TAP_USE_W = 10;
localparam [MCD_EQ_TAP_W-1:0] MCD_EQ_TAP_ONE = 20'h4_0000;

// start taps of an 8PSK droop channel, one set per SPS bin
localparam integer MCD_EQ_SEED_BINS = 16;
localparam integer MCD_EQ_SEED_BIN_W = 4;
localparam integer MCD_EQ_Y_SHIFT = 1;
localparam integer MCD_EQ_SUM_W = 24;
localparam integer MCD_EQ_KEPT_W = 22;

// six lanes serve both halves of a symbol
localparam integer MCD_EQ_LANES = 6;
localparam integer MCD_EQ_FIR_HALF_TAP = 6;
localparam integer MCD_EQ_FIR_HALF_POS = 5;
localparam integer MCD_EQ_UPD_ONTIME_TAP = 5;
localparam integer MCD_EQ_UPD_ONTIME_POS = 12;
localparam integer MCD_EQ_UPD_HALF_POS = 8;

// quantized error, {sign, level} per part, level L stands for 2^(L + 5)
localparam integer MCD_EQ_QW = 4;
localparam integer MCD_EQ_QLEVEL_W = 3;
localparam integer MCD_EQ_QLEVELS = 7;
localparam integer MCD_EQ_QTHRESH_ONE = 48;
localparam integer MCD_EQ_QPOW_BASE = 5;
localparam integer MCD_EQ_GRAD_W = 23;
localparam integer MCD_EQ_STEP2_W = MCD_EQ_GRAD_W + 1;

// adaptation, the cma error works on y / 2^5
localparam integer MCD_EQ_REF_LOG2 = 13;
localparam integer MCD_EQ_CMA_YW = 12;
localparam integer MCD_EQ_CMA_Y_SHIFT = 6;
localparam integer MCD_EQ_CMA_ONE_LOG2 = 11;
localparam integer MCD_EQ_CMA_C_W = 13;
localparam integer MCD_EQ_STEP_BIAS = 1;
localparam integer MCD_EQ_SLOTS = 4;
localparam integer MCD_EQ_SLOT_W = 2;

// counters and pipeline
localparam integer MCD_EQ_AGE_W = 11;
localparam integer MCD_EQ_HOLD_MAX_LOG2 = 10;
localparam integer MCD_EQ_HOLD_RATE_OFFSET = 2;
localparam integer MCD_EQ_LATENCY = 13;

// active configuration word per channel
localparam integer MCD_EQ_CFG_TARGET_LSB = 0;
localparam integer MCD_EQ_CFG_RATE_LSB = 16;
localparam integer MCD_EQ_CFG_CMA_LSB = 20;
localparam integer MCD_EQ_CFG_LMS_LSB = 24;
localparam integer MCD_EQ_CFG_FREEZE = 28;
localparam integer MCD_EQ_CFG_SEED_BIN_LSB = 29;
localparam integer MCD_EQ_CFG_SEED = 33;
localparam integer MCD_EQ_CFG_W = 34;
localparam integer MCD_EQ_STEP_W = 4;
localparam integer MCD_EQ_SHIFT_W = 5;

// context words
localparam integer MCD_EQ_ECODE_W = 2 * MCD_EQ_QW;
// feedback slot: {sym, rcnt, track, err q, err i}
localparam integer MCD_EQ_FB_TRACK = MCD_EQ_ECODE_W;
localparam integer MCD_EQ_FB_RCNT_LSB = MCD_EQ_ECODE_W + 1;
localparam integer MCD_EQ_FB_TAG_LSB = MCD_EQ_FB_RCNT_LSB + 2;
localparam integer MCD_EQ_FB_W = MCD_EQ_FB_TAG_LSB + 8;
// pending half update: {valid, shift, err q, err i}
localparam integer MCD_EQ_PEND_SHIFT_LSB = MCD_EQ_ECODE_W;
localparam integer MCD_EQ_UPD_W = MCD_EQ_ECODE_W + MCD_EQ_SHIFT_W;
localparam integer MCD_EQ_PEND_VALID = MCD_EQ_UPD_W;
localparam integer MCD_EQ_PEND_W = MCD_EQ_PEND_VALID + 1;
