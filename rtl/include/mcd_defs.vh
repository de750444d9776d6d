// shared widths, lane item format and limits

// channels and lanes
localparam integer MCD_CH_W = 5;
localparam integer MCD_LANE_W = 1;
localparam integer MCD_EPOCH_W = 4;

// input and lane samples, the input user bit is the overrange flag
localparam integer MCD_IN_W = 16;
localparam integer MCD_IN_USER_W = 1;
localparam integer MCD_IN_COEF_W = 16;
localparam integer MCD_SW = 18;
localparam integer MCD_IDX_W = 48;

// lane item header
localparam integer MCD_HDR_TOK = 0;
localparam integer MCD_HDR_FLUSH = 1;
localparam integer MCD_HDR_RESTART = 2;
localparam integer MCD_HDR_ONTIME = 3;
localparam integer MCD_HDR_EPOCH_LSB = 4;
localparam integer MCD_HDR_CH_LSB = 8;
localparam integer MCD_HDR_W = 13;

// committed configuration fields
localparam integer MCD_FREQ_W = 32;
localparam integer MCD_CIC_R_W = 7;
localparam integer MCD_HB_W = 3;
localparam integer MCD_SPS_W = 20;
localparam integer MCD_SPS_FRAC = 16;
localparam integer MCD_MOD_W = 2;
localparam integer MCD_ROLLOFF_W = 6;
localparam integer MCD_HOLD_W = 3;

// modulation codes
localparam [1:0] MCD_MOD_BPSK = 2'd0;
localparam [1:0] MCD_MOD_QPSK = 2'd1;
localparam [1:0] MCD_MOD_8PSK = 2'd2;

// decimation limits
localparam integer MCD_CIC_R_MIN = 2;
localparam integer MCD_CIC_R_MAX = 64;
localparam integer MCD_HB_MAX = 4;
localparam integer MCD_ROLLOFF_MIN = 5;
localparam integer MCD_ROLLOFF_MAX = 35;

// timing nco clamp d = 1/32, sps limits in q4.16
localparam integer MCD_TIM_CLAMP_SHIFT = 5;
localparam [MCD_SPS_W-1:0] MCD_SPS_MIN = 20'd135301;
localparam [MCD_SPS_W-1:0] MCD_SPS_MAX = 20'd327680;

// lane load in 1/4096 of the input rate
localparam integer MCD_LOAD_W = 16;
localparam integer MCD_LOAD_LIMIT = 3686;

// symbol spacing and commit timing in cycles
localparam integer MCD_MIN_SPACING = 8;
localparam integer MCD_COMMIT_DELAY = 64;
localparam integer MCD_IN_LATENCY = 3;
localparam integer MCD_FB_SYM_W = 8;
localparam integer MCD_FB_DELAY = 4;

// tags of updates sent back up the lane
localparam integer MCD_RCNT_W = 2;

// coarse frequency estimate and hitless step, 2^-32 cycles per 2-sps item
localparam integer MCD_CFREQ_W = 32;
localparam integer MCD_EST_DELAY = 8;
localparam integer MCD_GDELAY_W = 8;

// output
localparam integer MCD_LLR_W = 6;
localparam integer MCD_LLR_WORD_W = 3 * MCD_LLR_W;
localparam integer MCD_TDATA_W = 24;
localparam integer MCD_TUSER_W = 7;
localparam integer MCD_TUSER_EPOCH_LSB = 0;
localparam integer MCD_TUSER_LOCK = 4;
localparam integer MCD_TUSER_RESTART = 5;
localparam integer MCD_TUSER_SLIP = 6;
localparam integer MCD_MER_W = 16;
