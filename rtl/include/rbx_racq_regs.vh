// rbx_racq configuration and status words

localparam integer RBX_RACQ_NCFG = 4;
localparam integer RBX_RACQ_NSTAT = 6;
localparam [32*RBX_RACQ_NCFG-1:0] RBX_RACQ_CFG_RESET = {32 * RBX_RACQ_NCFG{1'b0}};

// word 0: control
localparam integer RBX_RACQ_W_CTRL = 0;
localparam integer RBX_RACQ_CTRL_EN = 0;
localparam integer RBX_RACQ_CTRL_SHIFT_LSB = 4;
localparam integer RBX_RACQ_SHIFT_W = 4;
localparam integer RBX_RACQ_CTRL_LOSS_WIN_LSB = 8;
localparam integer RBX_RACQ_LOSS_WIN_W = 4;
localparam integer RBX_RACQ_LOSS_WIN_DEFAULT = 3;

// word 1: window length in chips, at least RBX_RACQ_WINDOW_MIN
localparam integer RBX_RACQ_W_WINDOW = 1;
localparam integer RBX_RACQ_WINDOW_W = 24;
localparam integer RBX_RACQ_WINDOW_MIN = 64;

// word 2: runner-up ratio, unsigned with 8 fraction bits
localparam integer RBX_RACQ_W_RATIO = 2;
localparam integer RBX_RACQ_RATIO_W = 16;
localparam integer RBX_RACQ_RATIO_FRAC = 8;

// word 3: range clock threshold, compared with its best correlation
localparam integer RBX_RACQ_W_CLK_THR = 3;
localparam integer RBX_RACQ_THR_W = 29;

// fold RAM and correlation widths
localparam integer RBX_RACQ_BIN_W = 24;
localparam integer RBX_RACQ_CORR_W = 30;
localparam integer RBX_RACQ_DEPTH = 384;

// status words
localparam integer RBX_RACQ_S_STATE = 0;
localparam integer RBX_RACQ_S_OFFSET_A = 1;
localparam integer RBX_RACQ_S_OFFSET_B = 2;
localparam integer RBX_RACQ_S_COUNTS = 3;
localparam integer RBX_RACQ_S_CLOCK_CORR = 4;
localparam integer RBX_RACQ_S_CHIPS = 5;

// status word 0 fields
localparam integer RBX_RACQ_STATE_LSB = 0;
localparam integer RBX_RACQ_STATE_OK = 4;
localparam integer RBX_RACQ_STATE_SAT = 5;
localparam integer RBX_RACQ_STATE_PASS_LSB = 8;
localparam integer RBX_RACQ_STATE_MISS_LSB = 16;

// sequencer states
localparam [2:0] RBX_RACQ_ST_IDLE = 3'd0;
localparam [2:0] RBX_RACQ_ST_SKIP = 3'd1;
localparam [2:0] RBX_RACQ_ST_FOLD = 3'd2;
localparam [2:0] RBX_RACQ_ST_EVAL = 3'd3;
localparam [2:0] RBX_RACQ_ST_REPORT = 3'd4;

// status words in reset
localparam [32*RBX_RACQ_NSTAT-1:0] RBX_RACQ_STAT_RESET = {32 * RBX_RACQ_NSTAT{1'b0}};
