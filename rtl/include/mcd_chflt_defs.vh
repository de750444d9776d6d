// mcd_chflt widths, coefficients and anti-alias thresholds

// item parameters carried through the cascade
localparam integer CHFLT_CFG_W = 6;
localparam integer CHFLT_CFG_HB_LSB = 0;
localparam integer CHFLT_CFG_SET_LSB = 3;
localparam integer CHFLT_SET_W = 3;

// halfband stages, coefficients in units of 2^-18 from the outer tap inwards
localparam integer CHFLT_NUM_HB = 4;
localparam integer CHFLT_HB_FRAC = 18;
localparam integer CHFLT_HB_ACC_W = 40;
localparam integer CHFLT_HB_CENTRE = 131072;

localparam integer CHFLT_HB0_TAPS = 7;
localparam integer CHFLT_HB0_C0 = -8295;
localparam integer CHFLT_HB0_C2 = 73830;

localparam integer CHFLT_HB1_TAPS = 7;
localparam integer CHFLT_HB1_C0 = -8612;
localparam integer CHFLT_HB1_C2 = 74134;

localparam integer CHFLT_HB2_TAPS = 11;
localparam integer CHFLT_HB2_C0 = 2150;
localparam integer CHFLT_HB2_C2 = -14399;
localparam integer CHFLT_HB2_C4 = 77799;

localparam integer CHFLT_HB3_TAPS = 19;
localparam integer CHFLT_HB3_C0 = 891;
localparam integer CHFLT_HB3_C2 = -3344;
localparam integer CHFLT_HB3_C4 = 9081;
localparam integer CHFLT_HB3_C6 = -22517;
localparam integer CHFLT_HB3_C8 = 81538;

// anti-alias filter, coefficients in units of 2^-16
localparam integer CHFLT_AA_TAPS = 23;
localparam integer CHFLT_AA_PAIRS = 12;
localparam integer CHFLT_AA_COEF_W = 18;
localparam integer CHFLT_AA_FRAC = 16;
localparam integer CHFLT_AA_ACC_W = 42;

// lowest ctl_sps of anti-alias sets 1 to 7, q4.16
localparam [19:0] CHFLT_AA_SPS1 = 20'd173670;
localparam [19:0] CHFLT_AA_SPS2 = 20'd190054;
localparam [19:0] CHFLT_AA_SPS3 = 20'd208404;
localparam [19:0] CHFLT_AA_SPS4 = 20'd228065;
localparam [19:0] CHFLT_AA_SPS5 = 20'd249692;
localparam [19:0] CHFLT_AA_SPS6 = 20'd273285;
localparam [19:0] CHFLT_AA_SPS7 = 20'd299500;

// cycles from gain_* to chflt_*
localparam integer CHFLT_LATENCY = 29;
