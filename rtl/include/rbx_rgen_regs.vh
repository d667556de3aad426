// rbx_rgen configuration and status words

localparam integer RBX_RGEN_NCFG = 1;
localparam integer RBX_RGEN_NSTAT = 3;
localparam [32*RBX_RGEN_NCFG-1:0] RBX_RGEN_CFG_RESET = {32 * RBX_RGEN_NCFG{1'b0}};

// word 0: control
localparam integer RBX_RGEN_W_CTRL = 0;
localparam integer RBX_RGEN_CTRL_EN = 0;

// pipeline delay from the DLL outputs to rng_data, clocks
localparam integer RBX_RGEN_LAT = 5;

// edge arithmetic
localparam integer RBX_RGEN_RECIP_SHIFT = 56;
localparam integer RBX_RGEN_RECIP_W = 26;
localparam integer RBX_RGEN_PHASE_DROP = 14;
localparam integer RBX_RGEN_FRAC_W = 12;
localparam integer RBX_RGEN_FULL = 2047;

// status words
localparam integer RBX_RGEN_S_STATE = 0;
localparam integer RBX_RGEN_S_COUNT_LO = 1;
localparam integer RBX_RGEN_S_COUNT_HI = 2;

// status word 0 fields
localparam integer RBX_RGEN_STATE_EN = 0;
localparam integer RBX_RGEN_STATE_GATE = 1;
localparam integer RBX_RGEN_STATE_BUILD_LSB = 4;
