// rbx_xnco configuration and status words

localparam integer RBX_XNCO_NCFG = 5;
localparam integer RBX_XNCO_NSTAT = 4;

// word 0: control
localparam integer RBX_XNCO_W_CTRL = 0;
localparam integer RBX_XNCO_CTRL_EN = 0;
localparam integer RBX_XNCO_CTRL_COHERENT = 1;

// words 1 and 2: turnaround ratio M/N, 1 to 4095 (zero is refused)
localparam integer RBX_XNCO_W_M = 1;
localparam integer RBX_XNCO_W_N = 2;
localparam integer RBX_XNCO_MN_LSB = 0;

// words 3 and 4: non-coherent frequency word, signed 40 bits
localparam integer RBX_XNCO_W_FREQ_LO = 3;
localparam integer RBX_XNCO_W_FREQ_HI = 4;

localparam [31:0] RBX_XNCO_M_RESET = 32'd240;
localparam [31:0] RBX_XNCO_N_RESET = 32'd221;
localparam [32*RBX_XNCO_NCFG-1:0] RBX_XNCO_CFG_RESET = {
  32'd0,
  32'd0,
  RBX_XNCO_N_RESET,
  RBX_XNCO_M_RESET,
  32'd0
};

// status words
localparam integer RBX_XNCO_S_STATE = 0;
localparam integer RBX_XNCO_S_Q_LO = 1;
localparam integer RBX_XNCO_S_Q_HI = 2;
localparam integer RBX_XNCO_S_REM = 3;

// state word bits
localparam integer RBX_XNCO_STATE_EN = 0;
localparam integer RBX_XNCO_STATE_COHERENT = 1;
localparam integer RBX_XNCO_STATE_EXACT = 2;
localparam integer RBX_XNCO_STATE_BUSY = 3;
localparam integer RBX_XNCO_STATE_READY = 4;

// remainder word: accumulator R and per-clock remainder r, 12 bits each
localparam integer RBX_XNCO_REM_ACC_LSB = 0;
localparam integer RBX_XNCO_REM_STEP_LSB = 16;

// status words in reset
localparam [32*RBX_XNCO_NSTAT-1:0] RBX_XNCO_STAT_RESET = {32 * RBX_XNCO_NSTAT{1'b0}};
