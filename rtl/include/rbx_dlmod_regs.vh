// rbx_dlmod configuration and status words

localparam integer RBX_DLMOD_NCFG = 8;
localparam integer RBX_DLMOD_NSTAT = 2;
localparam [32*RBX_DLMOD_NCFG-1:0] RBX_DLMOD_CFG_RESET = {32*RBX_DLMOD_NCFG{1'b0}};

// word 0: control
localparam integer RBX_DLMOD_W_CTRL = 0;
localparam integer RBX_DLMOD_CTRL_EN = 0;
localparam integer RBX_DLMOD_CTRL_TM_EN = 1;
localparam integer RBX_DLMOD_CTRL_TM_SUBCARRIER = 2;
localparam integer RBX_DLMOD_CTRL_RNG_EN = 3;

// words 1 and 2: modulation indices, 10 bits, LSB 2^-9 rad
localparam integer RBX_DLMOD_W_RNG_INDEX = 1;
localparam integer RBX_DLMOD_W_TM_INDEX = 2;
localparam integer RBX_DLMOD_INDEX_W = 10;

// words 3 and 4: telemetry bit and subcarrier NCO words, rate = word * 64 MHz / 2^32
localparam integer RBX_DLMOD_W_TM_BIT_FREQ = 3;
localparam integer RBX_DLMOD_W_TM_SC_FREQ = 4;

// word 5: peak DAC code, 1 to 8191; zero selects full scale
localparam integer RBX_DLMOD_W_AMPLITUDE = 5;
localparam integer RBX_DLMOD_AMPLITUDE_W = 13;

// status words
localparam integer RBX_DLMOD_S_STATE = 0;
localparam integer RBX_DLMOD_S_TM_BITS = 1;
localparam integer RBX_DLMOD_STATE_EN = 0;
localparam integer RBX_DLMOD_STATE_TM_BIT = 1;
localparam integer RBX_DLMOD_STATE_TM_CLK = 2;

// clocks from xnco_phase and rng_data to dac_data, and from the applied telemetry bit
localparam integer RBX_DLMOD_LAT = 13;
localparam integer RBX_DLMOD_TM_LAT = 13;

// status words in reset
localparam [32*RBX_DLMOD_NSTAT-1:0] RBX_DLMOD_STAT_RESET = {32 * RBX_DLMOD_NSTAT{1'b0}};
