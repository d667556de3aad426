// rbx_cpll configuration and status words

localparam integer RBX_CPLL_NCFG = 24;
localparam integer RBX_CPLL_NSTAT = 16;

// reset values: loop disabled, lock detector, floor and hand-over ready for use
localparam [31:0] RBX_CPLL_LOCK_RESET = 32'h8000_000E;
localparam [31:0] RBX_CPLL_LOCK_COUNT_RESET = 32'h0000_0408;
localparam [31:0] RBX_CPLL_FLOOR_RESET = 32'h0000_0400;
localparam [31:0] RBX_CPLL_HANDOVER_RESET = 32'h0000_0010;
localparam [32*RBX_CPLL_NCFG-1:0] RBX_CPLL_CFG_RESET = {
  {3{32'd0}},
  RBX_CPLL_HANDOVER_RESET,
  RBX_CPLL_FLOOR_RESET,
  {6{32'd0}},
  RBX_CPLL_LOCK_COUNT_RESET,
  RBX_CPLL_LOCK_RESET,
  {11{32'd0}}
};

// word 0: control
localparam integer RBX_CPLL_W_CTRL = 0;
localparam integer RBX_CPLL_CTRL_EN = 0;
localparam integer RBX_CPLL_CTRL_PRESET_EN = 1;
localparam integer RBX_CPLL_CTRL_FL_EN = 2;
localparam integer RBX_CPLL_CTRL_FL_STEP = 3;

// words 1 and 2: preset frequency word, signed 40 bits
localparam integer RBX_CPLL_W_PRESET_LO = 1;
localparam integer RBX_CPLL_W_PRESET_HI = 2;

// word 3: dump lengths and amplitude filter
localparam integer RBX_CPLL_W_LOOP = 3;
localparam integer RBX_CPLL_LOOP_WIDE_D_LSB = 0;
localparam integer RBX_CPLL_LOOP_TRACK_D_LSB = 4;
localparam integer RBX_CPLL_LOOP_AMP_SHIFT_LSB = 8;
localparam integer RBX_CPLL_D_W = 4;
localparam integer RBX_CPLL_D_MIN = 3;
localparam integer RBX_CPLL_D_MAX = 13;

// words 4 to 9: loop coefficients, wide set then tracking set
localparam integer RBX_CPLL_W_WIDE_K1 = 4;
localparam integer RBX_CPLL_W_WIDE_K2 = 5;
localparam integer RBX_CPLL_W_WIDE_K3 = 6;
localparam integer RBX_CPLL_W_TRACK_K1 = 7;
localparam integer RBX_CPLL_W_TRACK_K2 = 8;
localparam integer RBX_CPLL_W_TRACK_K3 = 9;
localparam integer RBX_CPLL_K_MANT_LSB = 0;
localparam integer RBX_CPLL_K_MANT_W = 16;
localparam integer RBX_CPLL_K_SHIFT_LSB = 16;
localparam integer RBX_CPLL_K_SHIFT_W = 6;

// commit limits of the K1 pair, K1 = mantissa 2^-shift: K1_track / 4 <= K1_wide <= 4^8 K1_track
localparam integer RBX_CPLL_K1_WIDE_OVER_TRACK_LOG2 = 16;
localparam integer RBX_CPLL_K1_WIDE_OVER_TRACK_MAX = 65536;
localparam integer RBX_CPLL_K1_TRACK_OVER_WIDE_LOG2 = 2;
localparam integer RBX_CPLL_K1_TRACK_OVER_WIDE_MAX = 4;

// word 10: amplitude floor for the reciprocal
localparam integer RBX_CPLL_W_AMP_FLOOR = 10;
localparam integer RBX_CPLL_AMP_W = 24;

// words 11 and 12: lock detector
localparam integer RBX_CPLL_W_LOCK = 11;
localparam integer RBX_CPLL_LOCK_WIN_LSB = 0;
localparam integer RBX_CPLL_LOCK_WIN_W = 5;
localparam integer RBX_CPLL_LOCK_WIN_MIN = 14;
localparam integer RBX_CPLL_LOCK_WIN_MAX = 20;
localparam integer RBX_CPLL_LOCK_FRAC_LSB = 16;
localparam integer RBX_CPLL_LOCK_FRAC_W = 16;
localparam integer RBX_CPLL_W_LOCK_COUNT = 12;
localparam integer RBX_CPLL_LOCK_CNT_LSB = 0;
localparam integer RBX_CPLL_LOSS_CNT_LSB = 8;
localparam integer RBX_CPLL_CNT_W = 8;

// word 13: pull-in timeout in units of 2^16 clocks, zero waits for ever
localparam integer RBX_CPLL_W_TIMEOUT = 13;
localparam integer RBX_CPLL_TIMEOUT_W = 16;
localparam integer RBX_CPLL_TIMEOUT_TICK_W = 16;

// word 14: false-lock detector
localparam integer RBX_CPLL_W_FL_CTRL = 14;
localparam integer RBX_CPLL_FL_SEG_LSB = 0;
localparam integer RBX_CPLL_FL_SEG_W = 4;
localparam integer RBX_CPLL_FL_SEG_MAX = 10;
localparam integer RBX_CPLL_FL_NSEG_LSB = 8;
localparam integer RBX_CPLL_FL_NSEG_W = 4;
localparam integer RBX_CPLL_FL_NSEG_MAX = 8;
localparam integer RBX_CPLL_FL_RATIO_LSB = 16;
localparam integer RBX_CPLL_FL_RATIO_W = 16;

// words 15 to 18: false-lock offsets, unsigned, 2^24 per 1 MHz, zero is off
localparam integer RBX_CPLL_W_FL_OFFSET0 = 15;
localparam integer RBX_CPLL_FL_N = 4;
localparam integer RBX_CPLL_FL_OFFSET_W = 24;

// word 19: lock floor, I^2 2^(w+8) > FLOOR P with P the window's mean total power
localparam integer RBX_CPLL_W_FLOOR = 19;
localparam integer RBX_CPLL_FLOOR_LSB = 0;
localparam integer RBX_CPLL_FLOOR_W = 16;

// word 20: hand-over, settling wait per step in loop time constants
localparam integer RBX_CPLL_W_HANDOVER = 20;
localparam integer RBX_CPLL_SETTLE_LSB = 0;
localparam integer RBX_CPLL_SETTLE_W = 8;
localparam integer RBX_CPLL_SETTLE_MIN = 16;

// hand-over steps and the time-constant count: 2^32 x 2.4 / (2 pi) per time constant
localparam integer RBX_CPLL_STEP_W = 3;
localparam integer RBX_CPLL_TAU_W = 40;
localparam [31:0] RBX_CPLL_TAU_UNIT = 32'd1640556661;
localparam integer RBX_CPLL_TAU_FRAC = 11;

// loop arithmetic
localparam integer RBX_CPLL_ERR_W = 24;
localparam integer RBX_CPLL_ERR_FRAC = 16;
localparam integer RBX_CPLL_DUMP_FRAC = 8;
localparam integer RBX_CPLL_FRAC_W = 32;
localparam integer RBX_CPLL_RATE_INT_W = 24;

// carrier sequencer states
localparam [2:0] RBX_CPLL_ST_IDLE = 3'd0;
localparam [2:0] RBX_CPLL_ST_SEARCH = 3'd1;
localparam [2:0] RBX_CPLL_ST_WAIT_ACQ = 3'd2;
localparam [2:0] RBX_CPLL_ST_PULL_IN = 3'd3;
localparam [2:0] RBX_CPLL_ST_LOCK = 3'd4;

// status words
localparam integer RBX_CPLL_S_STATE = 0;
localparam integer RBX_CPLL_S_FREQ_LO = 1;
localparam integer RBX_CPLL_S_FREQ_HI = 2;
localparam integer RBX_CPLL_S_RATE_LO = 3;
localparam integer RBX_CPLL_S_RATE_HI = 4;
localparam integer RBX_CPLL_S_PHASE_ERR = 5;
localparam integer RBX_CPLL_S_AMPLITUDE = 6;
localparam integer RBX_CPLL_S_LOCK_IQ = 7;
localparam integer RBX_CPLL_S_LOCK_RUN = 8;
localparam integer RBX_CPLL_S_FL_POWER0 = 9;
localparam integer RBX_CPLL_S_EVENTS = 13;
localparam integer RBX_CPLL_S_RECIP = 14;
localparam integer RBX_CPLL_S_LOCK_POWER = 15;

// status word 0 fields
localparam integer RBX_CPLL_STATE_LSB = 0;
localparam integer RBX_CPLL_STATE_LOCK = 4;
localparam integer RBX_CPLL_STATE_TRACK_SET = 5;
localparam integer RBX_CPLL_STATE_FALSE_LOCK = 6;
localparam integer RBX_CPLL_STATE_D_LSB = 8;
localparam integer RBX_CPLL_STATE_FL_SIDE_LSB = 12;
localparam integer RBX_CPLL_STATE_FL_INDEX_LSB = 16;
localparam integer RBX_CPLL_STATE_STEP_LSB = 20;

// lock window power: mean of (I^2 + Q^2) / 2^8 per sample
localparam integer RBX_CPLL_POWER_W = 24;
localparam integer RBX_CPLL_POWER_DROP = 8;

// status words in reset
localparam [32*RBX_CPLL_NSTAT-1:0] RBX_CPLL_STAT_RESET =
    {32 * RBX_CPLL_NSTAT{1'b0}} | (3 << (32 * RBX_CPLL_S_STATE + RBX_CPLL_STATE_D_LSB));
