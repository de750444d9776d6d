// carrier loop widths and constants

localparam integer CAR_PHASE_W = 32;
localparam integer CAR_FREQ_W = 48;
localparam integer CAR_FREQ_FRAC = 16;
localparam integer CAR_TAB_ADDR_W = 8;
localparam integer CAR_TAB_W = 16;
localparam integer CAR_COEF_W = 18;
localparam integer CAR_ROT_SHIFT = 15;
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

// feedback terms, 8192 c / 2^15 = c >>> 2 and 5793 (c +- s) / 2^15
localparam integer CAR_FB_RADIUS_SHIFT = 2;
localparam integer CAR_FB_KSHIFT = 15;
localparam signed [15:0] CAR_FB_KDIAG = 16'sd5793;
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
localparam integer CAR_HIT_8PSK = 1598;
localparam integer CAR_GEAR_ENTER_SHIFT = 6;
localparam integer CAR_GEAR_LEAVE_SHIFT = 5;

// symbol index and hitless step
localparam integer CAR_SYM_W = 8;
localparam integer CAR_STEP_W = 32;
localparam integer CAR_GDELAY_W = 8;

// loop context word
localparam integer CAR_LOOP_CTX_W = CAR_PHASE_W + CAR_FREQ_W;

// status context word
localparam integer CAR_ST_METRIC_LSB = 0;
localparam integer CAR_ST_TRACK = 16;
localparam integer CAR_ST_SYM_LSB = 17;
localparam integer CAR_ST_ARMED = 25;
localparam integer CAR_ST_COUNT_LSB = 26;
localparam integer CAR_ST_CTX_W = 34;

// latencies from the on-time input item
localparam integer CAR_LATENCY = 10;
localparam integer CAR_FB_LATENCY = 10;
localparam integer CAR_LOOP_WRITE_CYCLE = 7;

// decision codes
localparam [2:0] CAR_DEC_AXIS_I = 3'd0;
localparam [2:0] CAR_DEC_AXIS_Q = 3'd1;
localparam [2:0] CAR_DEC_DIAG = 3'd2;
