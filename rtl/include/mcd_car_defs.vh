// carrier loop widths and constants

localparam integer CAR_PHASE_W = 32;
localparam integer CAR_FREQ_W = 48;
localparam integer CAR_FREQ_FRAC = 16;
localparam integer CAR_TAB_ADDR_W = 8;
localparam integer CAR_TAB_W = 11;
localparam integer CAR_COEF_W = 13;
localparam integer CAR_ROT_SHIFT = 11;
localparam integer CAR_ERR_W = 20;

// reference points at the agc radius
localparam integer CAR_RADIUS = 8192;
localparam integer CAR_RADIUS_DIAG = 5793;

// 8psk sector test, tan(22.5 deg) = 53/128
localparam integer CAR_TAN_NUM = 53;
localparam integer CAR_TAN_SHIFT = 7;

// 1/sqrt(2) in the phase detector, 45/64
localparam integer CAR_DIAG_NUM = 45;
localparam integer CAR_DIAG_SHIFT = 6;

// feedback terms, 8192 c / 2^11 = 4 c and 5793 (c +- s) / 2^11
localparam integer CAR_FB_RADIUS_SHIFT = 2;
localparam integer CAR_FB_KSHIFT = 11;
localparam signed [15:0] CAR_FB_KDIAG = 16'sd5793;
localparam integer CAR_FB_PROD_W = CAR_COEF_W + 14;
localparam integer CAR_FB_TERM_W = 16;

// loop gains, code n gives e << (16 - n) and e << (30 - 2n)
localparam integer CAR_KP_BASE = 16;
localparam integer CAR_KI_BASE = 30;

// hit within pi/2M of the decision, 256 abs(e) < K r with K = 256, 106 and 51
localparam integer CAR_HIT_TAN_SHIFT = 8;
localparam integer CAR_HIT_CMP_W = CAR_ERR_W + CAR_HIT_TAN_SHIFT;

// coherent measure, long and short windows of the hard-limited M-th power
localparam integer CAR_LONG_W = 10;
localparam integer CAR_SHORT_W = 8;
localparam integer CAR_LONG_LOG = 8;
localparam integer CAR_SHORT_LOG = 6;
localparam integer CAR_SETTLE_MIN = 64;
localparam integer CAR_COH_MIN = 80;
localparam integer CAR_COH_LOW = 48;
localparam integer CAR_COH_MAG = 96;
localparam integer CAR_LOW_MAX = 64;
localparam integer CAR_LOW_W = 2;
localparam integer CAR_LOW_DROP = 2;


// symbol index and per-channel set
localparam integer CAR_SYM_W = 8;
localparam integer CAR_SYNC_WORD_W = 32;
localparam integer CAR_SYNC_T_W = 6;
localparam integer CAR_SYNC_EN_BIT = CAR_SYNC_WORD_W;
localparam integer CAR_SYNC_T_LSB = CAR_SYNC_WORD_W + 1;
localparam integer CAR_SYNC_SET_W = CAR_SYNC_T_LSB + CAR_SYNC_T_W;
localparam integer CAR_COPY_W = 32;

// frequency estimator
localparam integer CAR_ANGLE_W = 12;
localparam integer CAR_ORDER_W = 2;
localparam integer CAR_QUAD_W = 2;
localparam integer CAR_PHASOR_AW = 6;
localparam integer CAR_PHASOR_TAB_W = 9;
localparam integer CAR_SUM_W = 22;
localparam integer CAR_TERM_W = 10;
localparam integer CAR_HIST_DEPTH = 16;
localparam integer CAR_EST_WRITE_CYCLE = 17;
localparam integer CAR_EST_CLOSE_BQ = 1536;
localparam integer CAR_EST_CLOSE_8PSK = 2048;
localparam integer CAR_LAGS = 5;
localparam integer CAR_SUMS = CAR_LAGS + 1;
localparam integer CAR_KIND_W = 3;
localparam [CAR_KIND_W-1:0] CAR_ANG_A = 3'd0;
localparam [CAR_KIND_W-1:0] CAR_ANG_P1 = 3'd1;
localparam [CAR_KIND_W-1:0] CAR_ANG_P16 = 3'd5;
localparam integer CAR_ANG_SLOTS = 2;
localparam integer CAR_CLOSE_P1 = 3;
localparam integer CAR_FINE_W = 22;

// droop correction of the lag-one angle, gain in 1/64 and term in 1/128
localparam integer CAR_DROOP_AW = 6;
localparam integer CAR_DROOP_BIN_W = 4;
localparam integer CAR_DROOP_GAIN_W = 7;
localparam integer CAR_DROOP_TERM_W = 8;
localparam integer CAR_DROOP_W = CAR_DROOP_GAIN_W + CAR_DROOP_TERM_W;
localparam integer CAR_DROOP_SHIFT = 6;
localparam [CAR_DROOP_GAIN_W-1:0] CAR_DROOP_UNITY = 7'd64;

// acquisition counts after the estimate close
localparam integer CAR_COUNT_W = 12;
localparam integer CAR_STEP_FIRST = 4;
localparam integer CAR_SEND_OFFSET = 9;
localparam integer CAR_COPY_OFFSET = 17;
localparam integer CAR_RUN_OFFSET = 38;
localparam integer CAR_CHECK_OFFSET = 4;

// second estimate on the centred stream while the loop pulls in
localparam integer CAR_RECHECK_FIRST = 39;
localparam integer CAR_RECHECK_LAST = 550;
localparam integer CAR_RECHECK_CLOSE = 551;
localparam integer CAR_RECHECK_STEP = 552;
localparam integer CAR_RECHECK_STEP_LAST = 557;
localparam integer CAR_RECHECK_LOAD = 560;
localparam integer CAR_INCOH_MAX = 48;

// lock tolerances in 2^-32 cycles per symbol
localparam integer CAR_AGREE_W = CAR_FREQ_W - CAR_FREQ_FRAC + 2;
localparam [CAR_AGREE_W-1:0] CAR_AGREE_BQ = 34'h020000000;
localparam [CAR_AGREE_W-1:0] CAR_AGREE_8PSK = 34'h010000000;
localparam [CAR_AGREE_W-1:0] CAR_RANGE = 34'h01E000000;
localparam [CAR_AGREE_W-1:0] CAR_RECHECK_DEV = 34'h000C00000;

// hold bound, 5/4 of the agree bound, checked in carrier lock
localparam [CAR_AGREE_W-1:0] CAR_HOLD_BQ = 34'h028000000;
localparam [CAR_AGREE_W-1:0] CAR_HOLD_8PSK = 34'h014000000;

// slip detector on the octant of the short-window phasor
localparam integer CAR_OCT_W = 3;
localparam integer CAR_TURN_W = 5;
localparam integer CAR_TURN_SLIP = 6;
localparam integer CAR_OCT_MIN = 24;
localparam integer CAR_RUN_W = 3;
localparam integer CAR_RUN_DROP = 4;
localparam integer CAR_SINCE_W = 5;

// notes that keep one carrier jump to one slip, seen apart in the status word
localparam integer CAR_OWED_W = 5;
localparam integer CAR_OWED_WINDOWS = 31;
localparam integer CAR_NOTE_AGED = 0;
localparam integer CAR_NOTE_UP = 1;
localparam integer CAR_NOTE_DOWN = 2;
localparam integer CAR_NOTE_OWED_LSB = 3;
localparam integer CAR_NOTE_W = CAR_NOTE_OWED_LSB + CAR_OWED_W;

// sync-word correlator, one point index per symbol
localparam integer CAR_INDEX_W = 3;
localparam integer CAR_SYNC_HIST_W = CAR_SYNC_WORD_W * CAR_INDEX_W;
localparam integer CAR_FILL_W = 5;
localparam integer CAR_SYNC_CNT_W = 5;
localparam integer CAR_SYNC_COUNTS_W = CAR_SYNC_CNT_W << CAR_INDEX_W;

// frame flywheel, distances in symbols up to 65,535
localparam integer CAR_FRAME_W = 16;
localparam integer CAR_FRAME_MISS_W = 2;
localparam integer CAR_FRAME_MISSES = 4;

// active loop setting, CAR_ACQ and CAR_TRK below GEAR
localparam integer CAR_LOOP_GEAR_LSB = 8;
localparam integer CAR_GEAR_W = 8;
localparam integer CAR_LOOP_ACT_W = CAR_LOOP_GEAR_LSB + CAR_GEAR_W;

// gear shift, tolerance GEAR << (23 - m - n')
localparam integer CAR_CODE_W = 4;
localparam integer CAR_TOL_BASE = 23;
localparam integer CAR_TOL_W = CAR_GEAR_W + CAR_TOL_BASE;
localparam integer CAR_MISS_W = 2;
localparam integer CAR_MISS_LIMIT = 2;
localparam integer CAR_HOLD_LIMIT = 3;

// loop context word
localparam integer CAR_LOOP_SYM_LSB = CAR_PHASE_W + CAR_FREQ_W;
localparam integer CAR_LOOP_CTX_W = CAR_LOOP_SYM_LSB + CAR_SYM_W;

// status context word
localparam integer CAR_ST_TRACK = 0;
localparam integer CAR_ST_COUNT_LSB = 1;
localparam integer CAR_ST_RUN = 13;
localparam integer CAR_ST_LOCK = 14;
localparam integer CAR_ST_AGREE = 15;
localparam integer CAR_ST_MISS_LSB = 16;
localparam integer CAR_ST_WORD = 18;
localparam integer CAR_ST_FILL_LSB = 19;
localparam integer CAR_ST_COPY_LSB = 24;
localparam integer CAR_ST_FINE_LSB = 56;
localparam integer CAR_ST_SEEN = 78;
localparam integer CAR_ST_CODE_LSB = 79;
localparam integer CAR_ST_FREF_LSB = 83;
localparam integer CAR_ST_VALID = 115;
localparam integer CAR_ST_LONG_C_LSB = 116;
localparam integer CAR_ST_LONG_S_LSB = 126;
localparam integer CAR_ST_COH = 136;
localparam integer CAR_ST_LOW_LSB = 137;
localparam integer CAR_ST_PREV_VALID = 139;
localparam integer CAR_ST_PREV_LSB = 140;
localparam integer CAR_ST_REJECT = 143;
localparam integer CAR_ST_INCOH = 144;
localparam integer CAR_ST_W = 145;
localparam integer CAR_STATUS_FLAGS_W = 4;

// sync fields of the status context
localparam integer CAR_SY_SHORT_C_LSB = 0;
localparam integer CAR_SY_SHORT_S_LSB = 8;
localparam integer CAR_SY_OCT_LSB = 16;
localparam integer CAR_SY_OCT_VALID = 19;
localparam integer CAR_SY_TURN_LSB = 20;
localparam integer CAR_SY_RUN_LSB = 25;
localparam integer CAR_SY_RUN_SIGN = 28;
localparam integer CAR_SY_SINCE_LSB = 29;
localparam integer CAR_SY_NOTE_LSB = 34;
localparam integer CAR_SY_W = CAR_SY_NOTE_LSB + CAR_NOTE_W;

// correlator counts of the next symbol and their largest count and rotation
localparam integer CAR_SYNC_BEST_W = CAR_SYNC_CNT_W + CAR_INDEX_W;
localparam integer CAR_CTX_SY_LSB = CAR_ST_W;
localparam integer CAR_CTX_COUNT_LSB = CAR_CTX_SY_LSB + CAR_SY_W;
localparam integer CAR_CTX_BEST_LSB = CAR_CTX_COUNT_LSB + CAR_SYNC_COUNTS_W;
localparam integer CAR_CTX_FRAME_LSB = CAR_CTX_BEST_LSB + CAR_SYNC_BEST_W;

// frame fields of the status context
localparam integer CAR_FR_LOCK = 0;
localparam integer CAR_FR_PERIOD_LSB = 1;
localparam integer CAR_FR_DIST_LSB = CAR_FR_PERIOD_LSB + CAR_FRAME_W;
localparam integer CAR_FR_MISS_LSB = CAR_FR_DIST_LSB + CAR_FRAME_W;
localparam integer CAR_FR_W = CAR_FR_MISS_LSB + CAR_FRAME_MISS_W;
localparam integer CAR_CTX_W = CAR_CTX_FRAME_LSB + CAR_FR_W;

// latencies from the on-time input item
localparam integer CAR_LATENCY = 10;
localparam integer CAR_FB_LATENCY = 10;
localparam integer CAR_LOOP_WRITE_CYCLE = 7;

// decision codes
localparam integer CAR_DEC_W = 3;
localparam [CAR_DEC_W-1:0] CAR_DEC_AXIS_I = 3'd0;
localparam [CAR_DEC_W-1:0] CAR_DEC_AXIS_Q = 3'd1;
localparam [CAR_DEC_W-1:0] CAR_DEC_DIAG = 3'd2;
