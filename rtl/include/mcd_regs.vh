// apb register map

localparam integer MCD_APB_AW = 12;
localparam integer MCD_REG_W = 32;
localparam integer MCD_APB_STRB_W = MCD_REG_W / 8;
localparam integer MCD_APB_PROT_W = 3;

// global registers
localparam [11:0] MCD_REG_ID = 12'h000;
localparam [11:0] MCD_REG_BUILD = 12'h004;
localparam [11:0] MCD_REG_COMMIT = 12'h008;
localparam [11:0] MCD_REG_IRQ_STATUS = 12'h00C;
localparam [11:0] MCD_REG_IRQ_ENABLE = 12'h010;
localparam [11:0] MCD_REG_IC_COMMIT = 12'h014;
localparam [11:0] MCD_REG_IC_DC = 12'h018;
localparam [11:0] MCD_REG_IC_IQ = 12'h01C;
localparam [11:0] MCD_REG_GLB_EVENT = 12'h020;
localparam [11:0] MCD_REG_GLB_ENABLE = 12'h024;
localparam [11:0] MCD_REG_OVR_COUNT = 12'h028;
localparam [11:0] MCD_REG_IC_IDX_LO = 12'h030;
localparam [11:0] MCD_REG_IC_IDX_HI = 12'h034;
localparam [11:0] MCD_REG_SAMPLE_IDX_LO = 12'h038;
localparam [11:0] MCD_REG_SAMPLE_IDX_HI = 12'h03C;
localparam [11:0] MCD_REG_LANE0_LOAD = 12'h040;
localparam [11:0] MCD_REG_LANE1_LOAD = 12'h044;

localparam [31:0] MCD_ID_VALUE = 32'h4D43_4401;

// build fields
localparam integer MCD_BUILD_CHANNELS_LSB = 0;
localparam integer MCD_BUILD_CHANNELS_W = 6;
localparam integer MCD_BUILD_LANES_LSB = 8;
localparam integer MCD_BUILD_LANES_W = 2;

// channel window
localparam [11:0] MCD_CH_BASE = 12'h100;
localparam integer MCD_CH_STRIDE_LOG2 = 6;

// channel registers, offset in window
localparam [5:0] MCD_CH_FREQ = 6'h00;
localparam [5:0] MCD_CH_DECIM = 6'h04;
localparam [5:0] MCD_CH_MODE = 6'h08;
localparam [5:0] MCD_CH_LOOP = 6'h0C;
localparam [5:0] MCD_CH_SYNC = 6'h10;
localparam [5:0] MCD_CH_EQ = 6'h14;
localparam [5:0] MCD_CH_AGC = 6'h18;
localparam [5:0] MCD_CH_STATUS = 6'h1C;
localparam [5:0] MCD_CH_MER = 6'h20;
localparam [5:0] MCD_CH_CMT_IDX_LO = 6'h24;
localparam [5:0] MCD_CH_CMT_IDX_HI = 6'h28;
localparam [5:0] MCD_CH_RST_IDX_LO = 6'h2C;
localparam [5:0] MCD_CH_RST_IDX_HI = 6'h30;
localparam [5:0] MCD_CH_DROPS = 6'h34;
localparam [5:0] MCD_CH_ERRS = 6'h38;
localparam [5:0] MCD_CH_EVENT = 6'h3C;

// decim fields
localparam integer MCD_DECIM_CIC_R_LSB = 0;
localparam integer MCD_DECIM_HB_LSB = 8;
localparam integer MCD_DECIM_SPS_LSB = 12;

// mode fields
localparam integer MCD_MODE_MOD_LSB = 0;
localparam integer MCD_MODE_ROLLOFF_LSB = 8;
localparam integer MCD_MODE_LANE = 16;
localparam integer MCD_MODE_SYNC_EN = 17;
localparam integer MCD_MODE_SYNC_T_LSB = 24;
localparam integer MCD_MODE_SYNC_T_W = 6;
localparam integer MCD_MODE_OFF = 31;

// sync threshold, legal from 17 to 32 while the word is enabled
localparam integer MCD_SYNC_T_MIN = 17;
localparam integer MCD_SYNC_T_MAX = 32;

// loop fields, 4-bit codes and the 8-bit gear-shift tolerance
localparam integer MCD_LOOP_CAR_ACQ_LSB = 0;
localparam integer MCD_LOOP_CAR_TRK_LSB = 4;
localparam integer MCD_LOOP_TIM_ACQ_LSB = 8;
localparam integer MCD_LOOP_TIM_TRK_LSB = 12;
localparam integer MCD_LOOP_GEAR_LSB = 16;

// eq and agc fields
localparam integer MCD_EQ_CMA_MU_LSB = 0;
localparam integer MCD_EQ_LMS_MU_LSB = 4;
localparam integer MCD_EQ_FREEZE = 8;
localparam integer MCD_AGC_TARGET_LSB = 0;
localparam integer MCD_AGC_RATE_LSB = 16;

// status fields
localparam integer MCD_STATUS_EPOCH_LSB = 0;
localparam integer MCD_STATUS_LOCK = 4;
localparam integer MCD_STATUS_TRACK = 5;
localparam integer MCD_STATUS_BUSY = 6;
localparam integer MCD_STATUS_ENABLED = 7;
localparam integer MCD_STATUS_REFUSE_LSB = 8;
localparam integer MCD_STATUS_GATED = 11;
localparam integer MCD_STATUS_LANE = 12;
localparam integer MCD_STATUS_CARLOCK = 13;

// refusal reasons
localparam integer MCD_REFUSE_W = 3;
localparam [MCD_REFUSE_W-1:0] MCD_REFUSE_NONE = 3'd0;
localparam [MCD_REFUSE_W-1:0] MCD_REFUSE_LOAD = 3'd1;
localparam [MCD_REFUSE_W-1:0] MCD_REFUSE_SPACING = 3'd2;
localparam [MCD_REFUSE_W-1:0] MCD_REFUSE_RANGE = 3'd3;
localparam [MCD_REFUSE_W-1:0] MCD_REFUSE_BUSY = 3'd4;
localparam [MCD_REFUSE_W-1:0] MCD_REFUSE_OVERLAP = 3'd5;

// channel event bits
localparam integer MCD_EVENT_REFUSED = 0;
localparam integer MCD_EVENT_EPOCH = 1;
localparam integer MCD_EVENT_DROP = 2;
localparam integer MCD_EVENT_OVERFLOW = 3;
localparam integer MCD_EVENT_LOCK = 4;
localparam integer MCD_EVENT_SLIP = 5;
localparam integer MCD_EVENT_W = 6;

// reset values
localparam [31:0] MCD_RST_FREQ = 32'h0000_0000;
localparam [31:0] MCD_RST_DECIM = 32'h4000_0108;
localparam [31:0] MCD_RST_MODE = 32'h1E00_1401;
localparam [31:0] MCD_RST_LOOP = 32'h0040_8784;
localparam [31:0] MCD_RST_SYNC = 32'h1ACF_FC1D;
localparam [31:0] MCD_RST_EQ = 32'h0000_00AA;
localparam [31:0] MCD_RST_AGC = 32'h0006_2000;
localparam [31:0] MCD_RST_IC_DC = 32'h0000_0000;
localparam [31:0] MCD_RST_IC_IQ = 32'h0000_4000;
