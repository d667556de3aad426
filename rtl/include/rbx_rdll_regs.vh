// rbx_rdll configuration and status words

localparam integer RBX_RDLL_NCFG = 26;
localparam integer RBX_RDLL_NSTAT = 12;
localparam [32*RBX_RDLL_NCFG-1:0] RBX_RDLL_CFG_RESET = {32 * RBX_RDLL_NCFG{1'b0}};

// components
localparam integer RBX_RDLL_NCOMP = 6;
localparam integer RBX_RDLL_PHASE_W = 6;
localparam integer RBX_RDLL_LEN_W = 7;
localparam integer RBX_RDLL_WEIGHT_W = 8;
localparam integer RBX_RDLL_SEQ_W = 64;
localparam integer RBX_RDLL_SEL_W = 3;

// word 0: control
localparam integer RBX_RDLL_W_CTRL = 0;
localparam integer RBX_RDLL_CTRL_EN = 0;
localparam integer RBX_RDLL_CTRL_QUARTER = 1;
localparam integer RBX_RDLL_CTRL_AID_EN = 2;
localparam integer RBX_RDLL_CTRL_RCLK_LSB = 4;
localparam integer RBX_RDLL_RCLK_MAX = 5;
localparam integer RBX_RDLL_CTRL_D_LSB = 8;
localparam integer RBX_RDLL_D_W = 4;
localparam integer RBX_RDLL_D_MIN = 3;
localparam integer RBX_RDLL_D_MAX = 10;
localparam integer RBX_RDLL_CTRL_AMP_SHIFT_LSB = 12;
localparam integer RBX_RDLL_AMP_SHIFT_W = 4;
localparam integer RBX_RDLL_CTRL_LOCK_CNT_LSB = 16;
localparam integer RBX_RDLL_CTRL_LOSS_CNT_LSB = 24;
localparam integer RBX_RDLL_CNT_W = 8;

// words 1 and 2: nominal code frequency word, unsigned 40 bits
localparam integer RBX_RDLL_W_FREQ_LO = 1;
localparam integer RBX_RDLL_W_FREQ_HI = 2;

// words 3 and 4: loop coefficients
localparam integer RBX_RDLL_W_K1 = 3;
localparam integer RBX_RDLL_W_K2 = 4;
localparam integer RBX_RDLL_K_MANT_LSB = 0;
localparam integer RBX_RDLL_K_MANT_W = 16;
localparam integer RBX_RDLL_K_SHIFT_LSB = 16;
localparam integer RBX_RDLL_K_SHIFT_W = 6;

// word 5: carrier aiding ratio, signed, LSB 2^-32
localparam integer RBX_RDLL_W_AID = 5;
localparam integer RBX_RDLL_AID_W = 24;
localparam integer RBX_RDLL_AID_FRAC = 32;

// words 6 and 7: prompt amplitude floor and lock threshold
localparam integer RBX_RDLL_W_AMP_FLOOR = 6;
localparam integer RBX_RDLL_W_LOCK_THR = 7;
localparam integer RBX_RDLL_AMP_W = 20;
localparam integer RBX_RDLL_AMP_FLOOR_MIN = 64;

// words 8 to 13: component length and weight
localparam integer RBX_RDLL_W_COMP0 = 8;
localparam integer RBX_RDLL_COMP_LEN_LSB = 0;
localparam integer RBX_RDLL_COMP_WEIGHT_LSB = 8;

// words 14 to 25: component sequences, two words each, chip 0 in bit 0
localparam integer RBX_RDLL_W_SEQ0 = 14;

// sample path and loop arithmetic
localparam integer RBX_RDLL_POS_W = 15;
localparam integer RBX_RDLL_REP_FRAC = 13;
localparam integer RBX_RDLL_REP_W = 15;
localparam integer RBX_RDLL_DUMP_W = 20;
localparam integer RBX_RDLL_DUMP_FRAC = 2;
localparam integer RBX_RDLL_ERR_W = 24;
localparam integer RBX_RDLL_ERR_FRAC = 16;
localparam integer RBX_RDLL_RECIP_W = 24;
localparam integer RBX_RDLL_RECIP_NUM_W = 30;
localparam integer RBX_RDLL_AMP_FRAC = 8;
localparam integer RBX_RDLL_INT_W = 64;
localparam integer RBX_RDLL_INT_FRAC = 24;
localparam integer RBX_RDLL_FOLD_W = 24;

// ranging sequencer states
localparam [1:0] RBX_RDLL_ST_CLOCK = 2'd0;
localparam [1:0] RBX_RDLL_ST_ACQ = 2'd1;
localparam [1:0] RBX_RDLL_ST_TRACK = 2'd2;

// status words
localparam integer RBX_RDLL_S_STATE = 0;
localparam integer RBX_RDLL_S_FREQ_LO = 1;
localparam integer RBX_RDLL_S_FREQ_HI = 2;
localparam integer RBX_RDLL_S_INT_LO = 3;
localparam integer RBX_RDLL_S_INT_HI = 4;
localparam integer RBX_RDLL_S_AMPLITUDE = 5;
localparam integer RBX_RDLL_S_ERROR = 6;
localparam integer RBX_RDLL_S_RECIP = 7;
localparam integer RBX_RDLL_S_PHASE_A = 8;
localparam integer RBX_RDLL_S_PHASE_B = 9;
localparam integer RBX_RDLL_S_COUNT_LO = 10;
localparam integer RBX_RDLL_S_COUNT_HI = 11;

// status word 0 fields
localparam integer RBX_RDLL_STATE_LSB = 0;
localparam integer RBX_RDLL_STATE_LOCK = 2;
localparam integer RBX_RDLL_STATE_LOAD_PENDING = 3;
localparam integer RBX_RDLL_STATE_LOCK_RUN_LSB = 8;
localparam integer RBX_RDLL_STATE_LOSS_RUN_LSB = 16;

// status words in reset
localparam [32*RBX_RDLL_NSTAT-1:0] RBX_RDLL_STAT_RESET = {32 * RBX_RDLL_NSTAT{1'b0}};
