// rbx_tcd configuration and status words

localparam integer RBX_TCD_NCFG = 16;
localparam integer RBX_TCD_NSTAT = 12;
localparam [32*RBX_TCD_NCFG-1:0] RBX_TCD_CFG_RESET = {32 * RBX_TCD_NCFG{1'b0}};

// word 0: control
localparam integer RBX_TCD_W_CTRL = 0;
localparam integer RBX_TCD_CTRL_EN = 0;
localparam integer RBX_TCD_CTRL_AID_EN = 1;
localparam integer RBX_TCD_CTRL_LOCK_CNT_LSB = 8;
localparam integer RBX_TCD_CTRL_LOSS_CNT_LSB = 16;
localparam integer RBX_TCD_CNT_W = 8;

// words 1 to 4: subcarrier and symbol NCO words, unsigned 40 bits, 2^40 per 64 MHz
localparam integer RBX_TCD_W_SC_FREQ_LO = 1;
localparam integer RBX_TCD_W_SC_FREQ_HI = 2;
localparam integer RBX_TCD_W_SYM_FREQ_LO = 3;
localparam integer RBX_TCD_W_SYM_FREQ_HI = 4;
localparam integer RBX_TCD_NCO_W = 40;

// word 5: subcarrier aiding ratio to the carrier word, signed, LSB 2^-32
localparam integer RBX_TCD_W_SC_AID = 5;
localparam integer RBX_TCD_AID_W = 24;
localparam integer RBX_TCD_AID_FRAC = 32;

// words 6 to 9: Costas and DTTL coefficients
localparam integer RBX_TCD_W_COSTAS_K1 = 6;
localparam integer RBX_TCD_W_COSTAS_K2 = 7;
localparam integer RBX_TCD_W_DTTL_K1 = 8;
localparam integer RBX_TCD_W_DTTL_K2 = 9;
localparam integer RBX_TCD_K_MANT_LSB = 0;
localparam integer RBX_TCD_K_MANT_W = 16;
localparam integer RBX_TCD_K_SHIFT_LSB = 16;
localparam integer RBX_TCD_K_SHIFT_W = 6;

// word 10: bit lock threshold
localparam integer RBX_TCD_W_LOCK_THR = 10;

// status words
localparam integer RBX_TCD_S_STATE = 0;
localparam integer RBX_TCD_S_SC_FREQ_LO = 1;
localparam integer RBX_TCD_S_SC_FREQ_HI = 2;
localparam integer RBX_TCD_S_SYM_FREQ_LO = 3;
localparam integer RBX_TCD_S_SYM_FREQ_HI = 4;
localparam integer RBX_TCD_S_EBN0 = 5;
localparam integer RBX_TCD_S_BITS = 6;
localparam integer RBX_TCD_S_DROPS = 7;
localparam integer RBX_TCD_S_FIFO = 8;
localparam integer RBX_TCD_S_AMPLITUDE = 9;
localparam integer RBX_TCD_S_LOCK_METRIC = 10;
localparam integer RBX_TCD_S_EVENTS = 11;

// state word bits
localparam integer RBX_TCD_STATE_EN = 0;
localparam integer RBX_TCD_STATE_BIT_LOCK = 1;

// soft bits and stream
localparam integer RBX_TCD_FIFO_DEPTH = 16;
