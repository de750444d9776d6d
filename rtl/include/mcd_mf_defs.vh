// mcd_mf widths

// matched filter
localparam integer MF_TAPS = 33;
localparam integer MF_PAIRS = 17;
localparam integer MF_COEF_W = 10;
localparam integer MF_FRAC = 9;
localparam integer MF_ACC_W = 29;

// stored width of each tap pair over all designs, outermost pair in the low
// nibble; scripts/gen_rrc_table.py checks every design against it
localparam [MF_PAIRS*4-1:0] MF_COEF_BITS = {
  4'd10,
  4'd9,
  4'd8,
  4'd7,
  4'd7,
  4'd7,
  4'd5,
  4'd6,
  4'd4,
  4'd6,
  4'd4,
  4'd5,
  4'd4,
  4'd5,
  4'd3,
  4'd5,
  4'd4
};

// channels below MF_ACQ_BELOW percent acquire with the design for MF_ACQ_ROLLOFF,
// which scripts/gen_rrc_table.py writes into mcd_mf_acq_coef.vh
localparam integer MF_ACQ_ROLLOFF = 35;
localparam integer MF_ACQ_BELOW = 20;

// a channel with hb = 0 below 4 samples per symbol acquires at every roll-off with
// the MF_ACQ_ROLLOFF design compensated for the CIC droop at the centre of its SPS bin
localparam integer MF_DROOP_BINS = 16;
localparam integer MF_DROOP_BIN_W = 4;

// coarse derotator, quarter-wave table and product
localparam integer MF_PHASE_W = 32;
localparam integer MF_SIN_ADDR_W = 7;
localparam integer MF_SIN_W = 10;
localparam integer MF_ROT_FRAC = 10;

// cycles from tim_* to mf_*
localparam integer MF_LATENCY = 12;
