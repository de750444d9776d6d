// control unit constants

// parameter set, one 32-bit word per shadow register
localparam integer MCD_CTL_SET_REGS = 7;
localparam integer MCD_CTL_SET_W = 7 * 32;
localparam integer MCD_CTL_PACK_W = 164;
localparam integer MCD_CTL_S_FREQ = 0;
localparam integer MCD_CTL_S_DECIM = 1;
localparam integer MCD_CTL_S_MODE = 2;
localparam integer MCD_CTL_S_LOOP = 3;
localparam integer MCD_CTL_S_SYNC = 4;
localparam integer MCD_CTL_S_EQ = 5;
localparam integer MCD_CTL_S_AGC = 6;

// writable bits of each register
localparam [31:0] MCD_CTL_MASK_FREQ = 32'hFFFF_FFFF;
localparam [31:0] MCD_CTL_MASK_DECIM = 32'hFFFF_F77F;
localparam [31:0] MCD_CTL_MASK_MODE = 32'hBF03_3F03;
localparam [31:0] MCD_CTL_MASK_LOOP = 32'h00FF_FFFF;
localparam [31:0] MCD_CTL_MASK_SYNC = 32'hFFFF_FFFF;
localparam [31:0] MCD_CTL_MASK_EQ = 32'h0000_01FF;
localparam [31:0] MCD_CTL_MASK_AGC = 32'h000F_FFFF;
localparam [MCD_CTL_SET_W-1:0] MCD_CTL_SET_MASK = {
  MCD_CTL_MASK_AGC,
  MCD_CTL_MASK_EQ,
  MCD_CTL_MASK_SYNC,
  MCD_CTL_MASK_LOOP,
  MCD_CTL_MASK_MODE,
  MCD_CTL_MASK_DECIM,
  MCD_CTL_MASK_FREQ
};

// channel states
localparam integer MCD_CTL_ST_W = 3;
localparam [2:0] MCD_CTL_ST_OFF = 3'd0;
localparam [2:0] MCD_CTL_ST_RUN = 3'd1;
localparam [2:0] MCD_CTL_ST_MOVE = 3'd2;
localparam [2:0] MCD_CTL_ST_DROP = 3'd3;
localparam [2:0] MCD_CTL_ST_WAIT = 3'd4;

// commit and restart timing
localparam integer MCD_CTL_DLY_W = 7;
localparam integer MCD_CTL_ARM_DELAY = MCD_COMMIT_DELAY + MCD_IN_LATENCY - 1;
localparam integer MCD_CTL_IC_DELAY = MCD_COMMIT_DELAY - 1;
localparam integer MCD_CTL_MOVE_SAMPLES = 256;
localparam integer MCD_CTL_CNT_W = 9;

// admission arithmetic
localparam integer MCD_CTL_LOAD_UNIT = 4096;
localparam integer MCD_CTL_CONTRIB_W = 12;
localparam integer MCD_CTL_THR_W = 14;
localparam integer MCD_CTL_P_W = 28;
localparam integer MCD_CTL_P0_W = 27;
localparam [MCD_CTL_P_W-1:0] MCD_CTL_P_MIN = 28'd655360;
localparam [MCD_CTL_P_W-1:0] MCD_CTL_P_MAX = 28'd262144000;
localparam integer MCD_CTL_HOLD_RESET = 2;
localparam integer MCD_CTL_HOLD_MAX = 7;

// spacing check, w = 2^hb x floor(sps x 31/32) and R x w
localparam integer MCD_CTL_WBASE_W = 3;
localparam integer MCD_CTL_W_W = MCD_CTL_WBASE_W + (1 << MCD_HB_W);
localparam integer MCD_CTL_R_WBASE_W = MCD_CIC_R_W + MCD_CTL_WBASE_W;
localparam integer MCD_CTL_R_W_W = MCD_CTL_R_WBASE_W + (1 << MCD_HB_W);

// last shift of the sync-word overlap check. A longer shift compares fewer
// than 17 entries, so it cannot reach a threshold that passes the range check.
localparam integer MCD_CTL_OVL_LAST = 15;

// hitless classification, abs(dfreq) x p <= floor(0.01 x 2^48)
localparam integer MCD_CTL_DF_W = 23;
localparam integer MCD_CTL_PHALF_W = 14;
localparam integer MCD_CTL_PROD_W = 51;
localparam [MCD_CTL_PROD_W-1:0] MCD_CTL_HITLESS_LIMIT = 51'd2814749767106;

// group delay from the mixer to mcd_mf, twice the chflt and interpolator delay
// per halfband count in cic output samples
localparam integer MCD_CTL_GD2_0 = 35;
localparam integer MCD_CTL_GD2_1 = 96;
localparam integer MCD_CTL_GD2_2 = 202;
localparam integer MCD_CTL_GD2_3 = 410;
localparam integer MCD_CTL_GD2_4 = 826;
localparam integer MCD_CTL_GD_TAB_W = 10;
localparam integer MCD_CTL_CIC_STAGES = 5;
localparam integer MCD_CTL_GD_SHIFT = 17;
localparam integer MCD_CTL_R_GD2_W = 17;
localparam integer MCD_CTL_D2_W = 18;
localparam integer MCD_CTL_GD_NUM_W = 35;
localparam integer MCD_CTL_GD_Q_W = 5;

// items counted after a hitless token, h = floor(g / 2) + 2
localparam integer MCD_CTL_GD_W = 8;
localparam integer MCD_CTL_HITLESS_EXTRA = 2;

// stored step width, the step is below 0.01 x 2^32 in magnitude
localparam integer MCD_CTL_MF_STEP_W = 26;
localparam integer MCD_CTL_STEP_SHIFT = 17;

// request order, one stamp per write
localparam integer MCD_CTL_STAMP_W = 5;

// counters
localparam integer MCD_CTL_DROPS_W = 16;
localparam integer MCD_CTL_SLIP_W = 16;
localparam integer MCD_CTL_OVF_W = 16;
localparam integer MCD_CTL_OVR_W = 32;
