// buffer depth from the lag bound, per build size
// kept out of mcd_sched_defs.vh, which is also included where NUM_CHANNELS is not declared
localparam integer MCD_SCHED_DEPTH = (NUM_CHANNELS > 8) ? 32 : ((NUM_CHANNELS > 4) ? 16 : 8);
localparam integer MCD_SCHED_AW = $clog2(MCD_SCHED_DEPTH);
