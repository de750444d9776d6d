// output unit constants

localparam integer MCD_OUT_DEPTH = 16;
localparam integer MCD_OUT_AW = 4;
localparam integer MCD_OUT_PTR_W = MCD_OUT_AW + 1;
localparam integer MCD_OUT_HALF = MCD_OUT_DEPTH / 2;

// fifo entry: llr word, epoch, lock, restart mark, slip
localparam integer MCD_OUT_EPOCH_LSB = MCD_LLR_WORD_W;
localparam integer MCD_OUT_LOCK = MCD_LLR_WORD_W + MCD_EPOCH_W;
localparam integer MCD_OUT_RESTART = MCD_OUT_LOCK + 1;
localparam integer MCD_OUT_SLIP = MCD_OUT_RESTART + 1;
localparam integer MCD_OUT_ENTRY_W = MCD_OUT_SLIP + 1;

// output queue
localparam integer MCD_OUT_QUEUE = 3;
localparam integer MCD_OUT_QPTR_W = 2;
