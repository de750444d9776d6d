// mcd_mf widths

// matched filter
localparam integer MF_TAPS = 33;
localparam integer MF_PAIRS = 17;
localparam integer MF_COEF_W = 11;
localparam integer MF_FRAC = 10;
localparam integer MF_ACC_W = 30;

// coarse derotator, quarter-wave table and product
localparam integer MF_PHASE_W = 32;
localparam integer MF_SIN_ADDR_W = 7;
localparam integer MF_SIN_W = 15;
localparam integer MF_ROT_FRAC = 15;

// cycles from tim_* to mf_*, and from a load request to its ram write
localparam integer MF_LATENCY = 12;
localparam integer MF_LOAD_CYCLES = 3;
