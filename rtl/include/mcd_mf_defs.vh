// mcd_mf widths

localparam integer MF_TAPS = 33;
localparam integer MF_PAIRS = 17;
localparam integer MF_COEF_W = 18;
localparam integer MF_FRAC = 17;
localparam integer MF_ACC_W = 42;

// cycles from tim_* to mf_*, and from a load request to its ram write
localparam integer MF_LATENCY = 8;
localparam integer MF_LOAD_CYCLES = 3;
