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
localparam integer RBX_TCD_CTRL_AMP_SHIFT_LSB = 24;
localparam integer RBX_TCD_AMP_SHIFT_W = 4;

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

// word 10: bit lock threshold, lock window and Eb/N0 window
localparam integer RBX_TCD_W_LOCK_THR = 10;
localparam integer RBX_TCD_THR_LSB = 0;
localparam integer RBX_TCD_THR_W = 16;
localparam integer RBX_TCD_LOCK_WIN_LSB = 16;
localparam integer RBX_TCD_EBN0_WIN_LSB = 20;
localparam integer RBX_TCD_WIN_W = 4;
localparam integer RBX_TCD_LOCK_WIN_MAX = 8;
localparam integer RBX_TCD_EBN0_WIN_MIN = 4;
localparam integer RBX_TCD_EBN0_WIN_MAX = 12;

// word 11: amplitude floor of both loops, dump LSB
localparam integer RBX_TCD_W_AMP_FLOOR = 11;
localparam integer RBX_TCD_AMP_W = 24;
localparam integer RBX_TCD_AMP_FLOOR_MIN = 64;

// ranges of the rate words (4 bit/s to 32 kbit/s, 2 kHz to 64 kHz)
localparam [39:0] RBX_TCD_SYM_MIN = 40'd68719;
localparam [39:0] RBX_TCD_SYM_MAX = 40'd549755814;
localparam [39:0] RBX_TCD_SC_MIN = 40'd34359738;
localparam [39:0] RBX_TCD_SC_MAX = 40'd1099511628;

// sample path and loop arithmetic
localparam integer RBX_TCD_CIC_W = 25;
localparam integer RBX_TCD_CIC_SHIFT = 9;
localparam integer RBX_TCD_ARM_W = 17;
localparam integer RBX_TCD_SEG_LEN = 1024;
localparam integer RBX_TCD_SEG_ACC_W = 28;
localparam integer RBX_TCD_SYM_ACC_W = 36;
localparam integer RBX_TCD_DUMP_W = 24;
localparam integer RBX_TCD_ERR_W = 24;
localparam integer RBX_TCD_ERR_FRAC = 16;
localparam integer RBX_TCD_RECIP_W = 24;
localparam integer RBX_TCD_RECIP_NUM_W = 30;
localparam integer RBX_TCD_AMP_FRAC = 8;
localparam integer RBX_TCD_INT_W = 64;
localparam integer RBX_TCD_INT_FRAC = 24;
localparam integer RBX_TCD_SOFT_W = 6;
localparam integer RBX_TCD_SOFT_MAX = 31;
localparam integer RBX_TCD_LOCK_SUM_W = 34;
localparam integer RBX_TCD_SYM_SUM_W = 26;
localparam integer RBX_TCD_S1_W = 36;
localparam integer RBX_TCD_S2_W = 60;
localparam integer RBX_TCD_EBN0_W = 16;
localparam integer RBX_TCD_LOG_FRAC = 8;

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
localparam integer RBX_TCD_STATE_RANGE = 2;
localparam integer RBX_TCD_STATE_SYM_LOCK = 3;
localparam integer RBX_TCD_STATE_SC_PASS = 4;
localparam integer RBX_TCD_STATE_PASS_RUN_LSB = 8;
localparam integer RBX_TCD_STATE_FAIL_RUN_LSB = 16;
localparam integer RBX_TCD_EBN0_VALID = 31;
localparam integer RBX_TCD_DROP_W = 16;

// soft bits and stream
localparam integer RBX_TCD_FIFO_DEPTH = 16;

// status words in reset
localparam [32*RBX_TCD_NSTAT-1:0] RBX_TCD_STAT_RESET =
    {32 * RBX_TCD_NSTAT{1'b0}} | (1 << (32 * RBX_TCD_S_STATE + RBX_TCD_STATE_RANGE));
