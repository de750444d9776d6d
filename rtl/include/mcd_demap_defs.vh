// demapper widths and constants

// symbols are rounded to z = y / 16 in 14 bits
localparam integer DEMAP_YW = 14;
localparam integer DEMAP_Y_SHIFT = 4;

localparam integer DEMAP_BLOCK_LOG2 = 10;
localparam integer DEMAP_SP_W = 38;
localparam integer DEMAP_SR_W = 24;
localparam integer DEMAP_SUMS_W = DEMAP_SP_W + DEMAP_SR_W + DEMAP_BLOCK_LOG2 + 1;
localparam integer DEMAP_SCALE_M_W = 10;
localparam integer DEMAP_SCALE_E_W = 6;
localparam integer DEMAP_SCALE_W = DEMAP_SCALE_M_W + DEMAP_SCALE_E_W;
localparam integer DEMAP_TAB_ADDR_W = 6;
localparam integer DEMAP_LOG_W = 10;
localparam integer DEMAP_LZ_W = 6;

// default scale 2^-5 until the first block ends
localparam [DEMAP_SCALE_M_W-1:0] DEMAP_SCALE_M_DEFAULT = 10'd512;
localparam [DEMAP_SCALE_E_W-1:0] DEMAP_SCALE_E_DEFAULT = 6'd14;
localparam integer DEMAP_SCALE_E_MAX = 63;
localparam integer DEMAP_SCALE_E_BASE = 22;

// q14 constants
localparam integer DEMAP_Q = 14;
localparam integer DEMAP_K_TWO_LOG2 = 15;
localparam integer DEMAP_K_SQRT2 = 23170;
localparam integer DEMAP_K_INV_SQRT2 = 11585;
localparam integer DEMAP_K_COS = 15137;
localparam integer DEMAP_K_2SIN = 12540;
localparam integer DEMAP_K_SUM = 21407;
localparam integer DEMAP_K_DIFF = 8867;

// 8psk sector test, tan(22.5 deg) = 53/128
localparam integer DEMAP_TAN_NUM = 53;
localparam integer DEMAP_TAN_SHIFT = 7;

// llr range
localparam integer DEMAP_LLR_MAX = 31;
localparam integer DEMAP_D_W = DEMAP_YW + 3;

// octave to q8.8 db, 3083/4096
localparam integer DEMAP_DB_NUM = 3083;
localparam integer DEMAP_DB_SHIFT = 12;

// lock, track and slip flags carried with the symbol
localparam integer DEMAP_FLAGS_W = 3;

// latencies from the input item
localparam integer DEMAP_LATENCY = 12;
localparam integer DEMAP_MER_LATENCY = 14;
