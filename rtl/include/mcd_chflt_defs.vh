// mcd_chflt widths, coefficients and anti-alias thresholds

// item parameters carried through the cascade
localparam integer CHFLT_CFG_W = 6;
localparam integer CHFLT_CFG_HB_LSB = 0;
localparam integer CHFLT_CFG_SET_LSB = 3;
localparam integer CHFLT_SET_W = 3;

// halfband stages, coefficients from the outer tap inwards, in units of 2^-frac
localparam integer CHFLT_NUM_HB = 4;

localparam integer CHFLT_HB0_TAPS = 7;
localparam integer CHFLT_HB0_FRAC = 9;
localparam integer CHFLT_HB0_ACC_W = 28;
localparam integer CHFLT_HB0_C0 = -16;
localparam integer CHFLT_HB0_C2 = 144;

localparam integer CHFLT_HB1_TAPS = 7;
localparam integer CHFLT_HB1_FRAC = 9;
localparam integer CHFLT_HB1_ACC_W = 28;
localparam integer CHFLT_HB1_C0 = -17;
localparam integer CHFLT_HB1_C2 = 145;

localparam integer CHFLT_HB2_TAPS = 11;
localparam integer CHFLT_HB2_FRAC = 10;
localparam integer CHFLT_HB2_ACC_W = 29;
localparam integer CHFLT_HB2_C0 = 9;
localparam integer CHFLT_HB2_C2 = -58;
localparam integer CHFLT_HB2_C4 = 305;

localparam integer CHFLT_HB3_TAPS = 27;
localparam integer CHFLT_HB3_FRAC = 14;
localparam integer CHFLT_HB3_ACC_W = 33;
localparam integer CHFLT_HB3_C0 = 30;
localparam integer CHFLT_HB3_C2 = -86;
localparam integer CHFLT_HB3_C4 = 198;
localparam integer CHFLT_HB3_C6 = -400;
localparam integer CHFLT_HB3_C8 = 766;
localparam integer CHFLT_HB3_C10 = -1559;
localparam integer CHFLT_HB3_C12 = 5153;

// anti-alias filter, coefficients in units of 2^-13
localparam integer CHFLT_AA_TAPS = 33;
localparam integer CHFLT_AA_PAIRS = 17;
localparam integer CHFLT_AA_FIELD_W = 15;
localparam integer CHFLT_AA_FRAC = 13;
localparam integer CHFLT_AA_ACC_W = 32;

// multiplier width of each pair, outermost pair in the low nibble
localparam [CHFLT_AA_PAIRS*4-1:0] CHFLT_AA_COEF_BITS = {
  4'd15,
  4'd13,
  4'd12,
  4'd11,
  4'd11,
  4'd10,
  4'd10,
  4'd10,
  4'd9,
  4'd9,
  4'd8,
  4'd8,
  4'd8,
  4'd7,
  4'd7,
  4'd7,
  4'd6
};

// lowest ctl_sps of anti-alias sets 1 to 6, q4.16
localparam [19:0] CHFLT_AA_SPS1 = 20'd160563;
localparam [19:0] CHFLT_AA_SPS2 = 20'd201851;
localparam [19:0] CHFLT_AA_SPS3 = 20'd239862;
localparam [19:0] CHFLT_AA_SPS4 = 20'd271319;
localparam [19:0] CHFLT_AA_SPS5 = 20'd294257;
localparam [19:0] CHFLT_AA_SPS6 = 20'd315228;

// bits kept below the output lsb in every shift-and-add row
localparam integer CHFLT_GUARD = 3;

// cycles from gain_* to chflt_*
localparam integer CHFLT_LATENCY = 26;
