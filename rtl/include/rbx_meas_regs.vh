// rbx_meas configuration and status words

localparam integer RBX_MEAS_NCFG = 1;
localparam integer RBX_MEAS_NSTAT = 23;
localparam [32*RBX_MEAS_NCFG-1:0] RBX_MEAS_CFG_RESET = {32 * RBX_MEAS_NCFG{1'b0}};

// word 0: control
localparam integer RBX_MEAS_W_CTRL = 0;
localparam integer RBX_MEAS_CTRL_EN = 0;
localparam integer RBX_MEAS_CTRL_PPS_EN = 1;
localparam integer RBX_MEAS_CTRL_SW_LATCH = 2;

// snapshot words
localparam integer RBX_MEAS_S_SEQ = 0;
localparam integer RBX_MEAS_S_CARR_CYCLES = 1;
localparam integer RBX_MEAS_S_CARR_FRAC_LO = 2;
localparam integer RBX_MEAS_S_CARR_FRAC_HI = 3;
localparam integer RBX_MEAS_S_CODE_PHASE_LO = 4;
localparam integer RBX_MEAS_S_CODE_PHASE_HI = 5;
localparam integer RBX_MEAS_S_CHIP_FRAC = 6;
localparam integer RBX_MEAS_S_CHIPS_LO = 7;
localparam integer RBX_MEAS_S_CHIPS_HI = 8;
localparam integer RBX_MEAS_S_DOPPLER_LO = 9;
localparam integer RBX_MEAS_S_DOPPLER_HI = 10;
localparam integer RBX_MEAS_S_RATE_LO = 11;
localparam integer RBX_MEAS_S_RATE_HI = 12;
localparam integer RBX_MEAS_S_TAG_LO = 13;
localparam integer RBX_MEAS_S_TAG_HI = 14;
localparam integer RBX_MEAS_S_STATE = 15;
// channel 1's carrier fields, as words 1 to 3 and 9 to 12 for channel 0; zero with CHANNELS = 1
localparam integer RBX_MEAS_S_CH1_CARR_CYCLES = 16;
localparam integer RBX_MEAS_S_CH1_CARR_FRAC_LO = 17;
localparam integer RBX_MEAS_S_CH1_CARR_FRAC_HI = 18;
localparam integer RBX_MEAS_S_CH1_DOPPLER_LO = 19;
localparam integer RBX_MEAS_S_CH1_DOPPLER_HI = 20;
localparam integer RBX_MEAS_S_CH1_RATE_LO = 21;
localparam integer RBX_MEAS_S_CH1_RATE_HI = 22;

// SEQ word fields
localparam integer RBX_MEAS_SEQ_NUM_LSB = 0;
localparam integer RBX_MEAS_SEQ_NUM_W = 16;
localparam integer RBX_MEAS_SEQ_PPS = 16;
localparam integer RBX_MEAS_SEQ_SW = 17;
localparam integer RBX_MEAS_SEQ_LOST = 18;
// the active reference on the latch clock (0 with CHANNELS = 1)
localparam integer RBX_MEAS_SEQ_REF = 19;

// STATE word fields
localparam integer RBX_MEAS_STATE_EN = 0;
localparam integer RBX_MEAS_STATE_PPS_EN = 1;
localparam integer RBX_MEAS_STATE_UNREAD = 2;
localparam integer RBX_MEAS_STATE_BUILD_LSB = 4;

// snapshot widths, and the clocks from the edge that samples pps high to the latch clock
localparam integer RBX_MEAS_CYCLES_W = 32;
localparam integer RBX_MEAS_TAG_W = 48;
localparam integer RBX_MEAS_CHIP_FRAC_LSB = 8;
localparam integer RBX_MEAS_PPS_DELAY = 2;

// status words in reset
localparam [32*RBX_MEAS_NSTAT-1:0] RBX_MEAS_STAT_RESET = {32 * RBX_MEAS_NSTAT{1'b0}};
