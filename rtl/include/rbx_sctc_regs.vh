// rbx_sctc configuration and status words

// block, commit group and flags of the group
localparam [3:0] RBX_BLK_SCTC = 4'hD;
localparam integer RBX_GRP_SCTC = 12;
localparam integer RBX_FLAG_SCTC_LOCK = 23;
localparam integer RBX_FLAG_SCTC_LOSS = 24;
localparam integer RBX_FLAG_SCTC_TIMEOUT = 25;
localparam integer RBX_FLAG_SCTC_FIFO_OVF = 26;
localparam integer RBX_FLAG_SCTC_SAT = 27;

localparam integer RBX_SCTC_NCFG = 15;
localparam integer RBX_SCTC_NSTAT = 13;

// word 0: control
localparam integer RBX_SCTC_W_CTRL = 0;
localparam integer RBX_SCTC_CTRL_EN = 0;
localparam integer RBX_SCTC_CTRL_MOD = 1;
localparam integer RBX_SCTC_CTRL_ROLLOFF = 2;
localparam integer RBX_SCTC_CTRL_PRESET_EN = 3;
localparam integer RBX_SCTC_CTRL_LOCK_CNT_LSB = 8;
localparam integer RBX_SCTC_CTRL_LOSS_CNT_LSB = 16;
localparam integer RBX_SCTC_CNT_W = 8;
localparam integer RBX_SCTC_CTRL_AMP_SHIFT_LSB = 24;
localparam integer RBX_SCTC_AMP_SHIFT_W = 4;

// modulation and roll-off codes
localparam [0:0] RBX_SCTC_MOD_BPSK = 1'b0;
localparam [0:0] RBX_SCTC_MOD_QPSK = 1'b1;
localparam [0:0] RBX_SCTC_ROLLOFF_035 = 1'b0;
localparam [0:0] RBX_SCTC_ROLLOFF_050 = 1'b1;

// word 1: symbol rate, unsigned, 2^32 per 64 MHz
localparam integer RBX_SCTC_W_SYM_FREQ = 1;
localparam integer RBX_SCTC_SYM_W = 32;

// words 2 and 3: carrier preset, signed 40 bits, 2^40 per 64 MHz
localparam integer RBX_SCTC_W_PRESET_LO = 2;
localparam integer RBX_SCTC_W_PRESET_HI = 3;
localparam integer RBX_SCTC_NCO_W = 40;

// words 4 to 9: loop coefficients, mantissa and shift
localparam integer RBX_SCTC_W_COSTAS_K1 = 4;
localparam integer RBX_SCTC_W_COSTAS_K2 = 5;
localparam integer RBX_SCTC_W_COSTAS_K3 = 6;
localparam integer RBX_SCTC_W_FLL_K = 7;
localparam integer RBX_SCTC_W_TIMING_K1 = 8;
localparam integer RBX_SCTC_W_TIMING_K2 = 9;
localparam integer RBX_SCTC_K_MANT_LSB = 0;
localparam integer RBX_SCTC_K_MANT_W = 16;
localparam integer RBX_SCTC_K_SHIFT_LSB = 16;
localparam integer RBX_SCTC_K_SHIFT_W = 6;

// word 10: lock threshold, lock window and Eb/N0 window
localparam integer RBX_SCTC_W_LOCK = 10;
localparam integer RBX_SCTC_THR_LSB = 0;
localparam integer RBX_SCTC_THR_W = 16;
localparam integer RBX_SCTC_LOCK_WIN_LSB = 16;
localparam integer RBX_SCTC_EBN0_WIN_LSB = 20;
localparam integer RBX_SCTC_WIN_W = 4;
localparam integer RBX_SCTC_WIN_MIN = 4;
localparam integer RBX_SCTC_WIN_MAX = 12;

// word 11: lock floor, LSB 2^-8
localparam integer RBX_SCTC_W_LOCK_FLOOR = 11;
localparam integer RBX_SCTC_FLOOR_LSB = 0;
localparam integer RBX_SCTC_FLOOR_W = 16;
localparam integer RBX_SCTC_FLOOR_FRAC = 8;

// word 12: amplitude floor of the reciprocals, 2^-8 AGC-output LSB
localparam integer RBX_SCTC_W_AMP_FLOOR = 12;
localparam integer RBX_SCTC_AMP_W = 24;
localparam integer RBX_SCTC_AMP_FRAC = 8;
localparam integer RBX_SCTC_AMP_FLOOR_MIN = 64;

// word 13: FLL pull-in length and lock timeout
localparam integer RBX_SCTC_W_PULL_IN = 13;
localparam integer RBX_SCTC_FLL_LEN_LSB = 0;
localparam integer RBX_SCTC_FLL_LEN_W = 5;
localparam integer RBX_SCTC_FLL_LEN_MAX = 16;
localparam integer RBX_SCTC_TIMEOUT_LSB = 16;
localparam integer RBX_SCTC_TIMEOUT_W = 16;
localparam integer RBX_SCTC_TIMEOUT_TICK_W = 16;

// word 14: search blocks and threshold
localparam integer RBX_SCTC_W_SEARCH = 14;
localparam integer RBX_SCTC_BLOCKS_LSB = 0;
localparam integer RBX_SCTC_BLOCKS_W = 4;
localparam integer RBX_SCTC_THRESH_LSB = 16;
localparam integer RBX_SCTC_THRESH_W = 16;
localparam integer RBX_SCTC_THRESH_FRAC = 8;

// reset configuration: disabled, BPSK at 1 Msym/s, 16 blocks at T = 2.480
localparam [31:0] RBX_SCTC_SYM_FREQ_RESET = 32'h0400_0000;
localparam [31:0] RBX_SCTC_SEARCH_RESET = 32'h027B_000F;
localparam [32*RBX_SCTC_NCFG-1:0] RBX_SCTC_CFG_RESET = {
  RBX_SCTC_SEARCH_RESET, {12{32'd0}}, RBX_SCTC_SYM_FREQ_RESET, 32'd0
};

// legal symbol words by modulation, checked at COMMIT
localparam [31:0] RBX_SCTC_SYM_MIN_BPSK = 32'd1073742;
localparam [31:0] RBX_SCTC_SYM_MIN_QPSK = 32'd12079596;
localparam [31:0] RBX_SCTC_SYM_MAX = 32'd67108864;

// status words
localparam integer RBX_SCTC_S_STATE = 0;
localparam integer RBX_SCTC_S_FREQ_LO = 1;
localparam integer RBX_SCTC_S_FREQ_HI = 2;
localparam integer RBX_SCTC_S_RATE_LO = 3;
localparam integer RBX_SCTC_S_RATE_HI = 4;
localparam integer RBX_SCTC_S_SYM_FREQ = 5;
localparam integer RBX_SCTC_S_EBN0 = 6;
localparam integer RBX_SCTC_S_SYMBOLS = 7;
localparam integer RBX_SCTC_S_BITS = 8;
localparam integer RBX_SCTC_S_DROPS = 9;
localparam integer RBX_SCTC_S_AMPLITUDE = 10;
localparam integer RBX_SCTC_S_LOCK_METRIC = 11;
localparam integer RBX_SCTC_S_EVENTS = 12;

// state word fields
localparam integer RBX_SCTC_STATE_LSB = 0;
localparam integer RBX_SCTC_STATE_W = 3;
localparam integer RBX_SCTC_STATE_EN = 3;
localparam integer RBX_SCTC_STATE_SYM_LOCK = 4;
localparam integer RBX_SCTC_STATE_PASS = 5;
localparam integer RBX_SCTC_STATE_MOD = 6;
localparam integer RBX_SCTC_STATE_ROLLOFF = 7;
localparam integer RBX_SCTC_STATE_HB_LSB = 8;
localparam integer RBX_SCTC_STATE_HB_W = 3;
localparam integer RBX_SCTC_STATE_STEP_LSB = 12;
localparam integer RBX_SCTC_STATE_STEP_W = 2;
localparam integer RBX_SCTC_STATE_PASS_RUN_LSB = 16;
localparam integer RBX_SCTC_STATE_FAIL_RUN_LSB = 24;
localparam integer RBX_SCTC_RUN_W = 8;

// sequencer states
localparam [2:0] RBX_SCTC_ST_IDLE = 3'd0;
localparam [2:0] RBX_SCTC_ST_SEARCH = 3'd1;
localparam [2:0] RBX_SCTC_ST_FLL = 3'd2;
localparam [2:0] RBX_SCTC_ST_LOCK = 3'd3;
localparam [2:0] RBX_SCTC_ST_TRACK = 3'd4;

// search prefilter steps
localparam [1:0] RBX_SCTC_STEP_250K = 2'd0;
localparam [1:0] RBX_SCTC_STEP_500K = 2'd1;
localparam [1:0] RBX_SCTC_STEP_1M = 2'd2;

// other status fields
localparam integer RBX_SCTC_EBN0_W = 16;
localparam integer RBX_SCTC_EBN0_VALID = 31;
localparam integer RBX_SCTC_DROP_W = 16;
localparam integer RBX_SCTC_METRIC_NUM_LSB = 0;
localparam integer RBX_SCTC_METRIC_DEN_LSB = 16;
localparam integer RBX_SCTC_METRIC_W = 16;
localparam integer RBX_SCTC_EVENT_LOCK_LSB = 0;
localparam integer RBX_SCTC_EVENT_LOSS_LSB = 8;
localparam integer RBX_SCTC_EVENT_TIMEOUT_LSB = 16;
localparam integer RBX_SCTC_EVENT_SAT_LSB = 24;
localparam integer RBX_SCTC_EVENT_W = 8;
