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

// lock metric
localparam integer CAR_METRIC_W = 16;
localparam integer CAR_METRIC_LEAK = 8;
localparam integer CAR_METRIC_STEP = 64;
localparam integer CAR_HIT_BPSK = 5793;
localparam integer CAR_HIT_QPSK = 3135;

// 8psk hit within atan(51/256) of the decision
localparam integer CAR_HIT_TAN_NUM = 51;
localparam integer CAR_HIT_TAN_SHIFT = 8;
localparam integer CAR_HIT_CMP_W = CAR_ERR_W + CAR_HIT_TAN_SHIFT;
localparam integer CAR_GEAR_ENTER_SHIFT = 6;
localparam integer CAR_GEAR_LEAVE_SHIFT = 5;

// symbol index and per-channel set
localparam integer CAR_SYM_W = 8;
localparam integer CAR_SYNC_WORD_W = 32;
localparam integer CAR_SYNC_SET_W = CAR_SYNC_WORD_W + 1;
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
localparam [1:0] CAR_ANG_A = 2'd0;
localparam [1:0] CAR_ANG_P1 = 2'd1;
localparam [1:0] CAR_ANG_P4 = 2'd2;
localparam [1:0] CAR_ANG_P16 = 2'd3;
localparam integer CAR_FINE_W = 22;

// acquisition counts after the estimate close
localparam integer CAR_COUNT_W = 12;
localparam integer CAR_STEP_FIRST = 4;
localparam integer CAR_SEND_OFFSET = 7;
localparam integer CAR_FLIGHT_FIRST = 8;
localparam integer CAR_COPY_OFFSET = 15;
localparam integer CAR_RUN_OFFSET = 36;
localparam integer CAR_SETTLE_OFFSET = 484;
localparam integer CAR_CHECK_OFFSET = 4;

// lock tolerances in 2^-32 cycles per symbol
localparam integer CAR_AGREE_W = CAR_FREQ_W - CAR_FREQ_FRAC + 2;
localparam [CAR_AGREE_W-1:0] CAR_AGREE_BQ = 34'h020000000;
localparam [CAR_AGREE_W-1:0] CAR_AGREE_8PSK = 34'h010000000;
localparam [CAR_AGREE_W-1:0] CAR_RANGE_BQ = 34'h01E000000;
localparam [CAR_AGREE_W-1:0] CAR_RANGE_8PSK = 34'h018000000;

// slip reference
localparam integer CAR_REF_Z_W = 40;
localparam integer CAR_REF_KP_SHIFT = 12;
localparam integer CAR_REF_KI_SHIFT = 18;

// sync-word correlator, one point index per symbol
localparam integer CAR_INDEX_W = 3;
localparam integer CAR_SYNC_HIST_W = CAR_SYNC_WORD_W * CAR_INDEX_W;
localparam integer CAR_FILL_W = 5;

// active loop setting, CAR_ACQ and CAR_TRK below GEAR
localparam integer CAR_LOOP_GEAR_LSB = 8;
localparam integer CAR_GEAR_W = 8;
localparam integer CAR_LOOP_ACT_W = CAR_LOOP_GEAR_LSB + CAR_GEAR_W;

// loop context word
localparam integer CAR_LOOP_CTX_W = CAR_PHASE_W + CAR_FREQ_W;

// status context word
localparam integer CAR_ST_METRIC_LSB = 0;
localparam integer CAR_ST_TRACK = 16;
localparam integer CAR_ST_SYM_LSB = 17;
localparam integer CAR_ST_COUNT_LSB = 25;
localparam integer CAR_ST_RUN = 37;
localparam integer CAR_ST_LOCK = 38;
localparam integer CAR_ST_AGREE = 39;
localparam integer CAR_ST_MISS = 40;
localparam integer CAR_ST_FOUND = 41;
localparam integer CAR_ST_FILL_LSB = 42;
localparam integer CAR_ST_COPY_LSB = 47;
localparam integer CAR_ST_FINE_LSB = 79;
localparam integer CAR_ST_ARMED_LSB = 101;
localparam integer CAR_ARMED_W = 2;
localparam integer CAR_ST_SETTLED = 103;
localparam integer CAR_ST_SEEN = 104;
localparam integer CAR_ST_CTX_W = 105;

// sync context word
localparam integer CAR_SY_HIST_LSB = 0;
localparam integer CAR_SY_REF_R_LSB = 96;
localparam integer CAR_SY_REF_Z_LSB = 128;
localparam integer CAR_SY_CTX_W = 168;

// latencies from the on-time input item
localparam integer CAR_LATENCY = 10;
localparam integer CAR_FB_LATENCY = 10;
localparam integer CAR_LOOP_WRITE_CYCLE = 7;

// decision codes
localparam integer CAR_DEC_W = 3;
localparam [CAR_DEC_W-1:0] CAR_DEC_AXIS_I = 3'd0;
localparam [CAR_DEC_W-1:0] CAR_DEC_AXIS_Q = 3'd1;
localparam [CAR_DEC_W-1:0] CAR_DEC_DIAG = 3'd2;
