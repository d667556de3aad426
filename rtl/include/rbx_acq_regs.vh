// rbx_acq configuration and status words

localparam integer RBX_ACQ_NCFG = 3;
localparam integer RBX_ACQ_NSTAT = 5;

// word 0: control
localparam integer RBX_ACQ_W_CTRL = 0;
localparam integer RBX_ACQ_CTRL_EN = 0;
localparam integer RBX_ACQ_CTRL_CONT = 1;
localparam integer RBX_ACQ_CTRL_RETRY = 2;

// word 1: blocks per search minus one (0 = 1 block, 15 = 16 blocks)
localparam integer RBX_ACQ_W_BLOCKS = 1;
localparam integer RBX_ACQ_BLOCKS_LSB = 0;
localparam integer RBX_ACQ_BLOCKS_W = 4;

// word 2: detection threshold, multiple of the noise floor, unsigned 8.8
localparam integer RBX_ACQ_W_THRESH = 2;
localparam integer RBX_ACQ_THRESH_LSB = 0;
localparam integer RBX_ACQ_THRESH_W = 16;
localparam integer RBX_ACQ_THRESH_FRAC = 8;

localparam [31:0] RBX_ACQ_THRESH_RESET = 32'h0000_0C00;
localparam [32*RBX_ACQ_NCFG-1:0] RBX_ACQ_CFG_RESET = {RBX_ACQ_THRESH_RESET, 32'd0, 32'd0};

// status words
localparam integer RBX_ACQ_S_STATE = 0;
localparam integer RBX_ACQ_S_PEAK_BIN = 1;
localparam integer RBX_ACQ_S_PEAK_POWER = 2;
localparam integer RBX_ACQ_S_NOISE_LO = 3;
localparam integer RBX_ACQ_S_NOISE_HI = 4;

// state word fields
localparam integer RBX_ACQ_STATE_LSB = 0;
localparam integer RBX_ACQ_STATE_W = 2;
localparam integer RBX_ACQ_STATE_ENGINE_BUSY = 2;
localparam integer RBX_ACQ_STATE_FOUND = 3;
localparam integer RBX_ACQ_STATE_DONE = 4;
localparam integer RBX_ACQ_STATE_BLOCKS_LSB = 8;
localparam integer RBX_ACQ_STATE_BLOCKS_W = 5;
localparam integer RBX_ACQ_STATE_SEARCHES_LSB = 16;
localparam integer RBX_ACQ_STATE_SEARCHES_W = 16;

// search states
localparam [1:0] RBX_ACQ_ST_IDLE = 2'd0;
localparam [1:0] RBX_ACQ_ST_SEARCH = 2'd1;
localparam [1:0] RBX_ACQ_ST_DECIDE = 2'd2;

// transform geometry and timing
localparam integer RBX_ACQ_POINTS = 1024;
localparam integer RBX_ACQ_ADDR_W = 10;
localparam integer RBX_ACQ_SEARCH_BIN = 410;
localparam integer RBX_ACQ_EDGE_BIN = 412;
localparam integer RBX_ACQ_NOISE_BINS = 820;
localparam integer RBX_ACQ_MIN_SPACING = 32;

// status words in reset
localparam [32*RBX_ACQ_NSTAT-1:0] RBX_ACQ_STAT_RESET = {32 * RBX_ACQ_NSTAT{1'b0}};
