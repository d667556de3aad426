// rbx_rgen configuration and status words

localparam integer RBX_RGEN_NCFG = 2;
localparam integer RBX_RGEN_NSTAT = 3;
localparam [32*RBX_RGEN_NCFG-1:0] RBX_RGEN_CFG_RESET = {32 * RBX_RGEN_NCFG{1'b0}};

// word 0: control
localparam integer RBX_RGEN_W_CTRL = 0;
localparam integer RBX_RGEN_CTRL_EN = 0;

// word 1: transparent gain, rng_data = phase x GAIN / 2^14 with the phase in 2^-16 cycle
localparam integer RBX_RGEN_W_GAIN = 1;
localparam integer RBX_RGEN_GAIN_LSB = 0;
localparam integer RBX_RGEN_GAIN_W = 16;

// pipeline delay from the DLL outputs to rng_data, clocks
localparam integer RBX_RGEN_LAT = 14;

// edge arithmetic
localparam integer RBX_RGEN_RECIP_SHIFT = 56;
localparam integer RBX_RGEN_RECIP_W = 26;
localparam integer RBX_RGEN_RECIP_SPLIT = 20;
localparam integer RBX_RGEN_PHASE_DROP = 14;
localparam integer RBX_RGEN_FRAC_W = 12;
localparam integer RBX_RGEN_FULL = 2047;

// shaped edge: LEN clocks, 2^PHASE_W table points a clock, entries (2 S - 1) x FULL x 2^GUARD
localparam integer RBX_RGEN_EDGE_LEN = 12;
localparam integer RBX_RGEN_EDGE_STEP_W = 4;
localparam integer RBX_RGEN_EDGE_PHASE_W = 5;
localparam integer RBX_RGEN_EDGE_GUARD = 3;
localparam integer RBX_RGEN_EDGE_VALUE_W = 15;
localparam integer RBX_RGEN_EDGE_SLOPE_W = 9;

// status words
localparam integer RBX_RGEN_S_STATE = 0;
localparam integer RBX_RGEN_S_COUNT_LO = 1;
localparam integer RBX_RGEN_S_COUNT_HI = 2;

// status word 0 fields
localparam integer RBX_RGEN_STATE_EN = 0;
localparam integer RBX_RGEN_STATE_GATE = 1;
localparam integer RBX_RGEN_STATE_SAT = 2;
localparam integer RBX_RGEN_STATE_BUILD_LSB = 4;

// transparent turnaround: I/Q interpolated by 4, phase at 32 Msps, decimated by 4, FIR at 8 Msps,
// gain, CIC interpolator to 64 Msps
localparam integer RBX_RGEN_T_UP1_W = 18;
localparam integer RBX_RGEN_T_UP1_FRAC = 1;
localparam integer RBX_RGEN_T_UP2_W = 19;
localparam integer RBX_RGEN_T_UP2_FRAC = 0;
localparam integer RBX_RGEN_T_DOWN1_W = 19;
localparam integer RBX_RGEN_T_DOWN1_FRAC = 2;
localparam integer RBX_RGEN_T_DOWN2_FRAC = -2;
localparam integer RBX_RGEN_T_PHASE_W = 16;
// locked wipe-off samples before the gate opens, the reach of the halfbands with margin
localparam integer RBX_RGEN_T_GATE_HOLD = 48;
localparam integer RBX_RGEN_T_CORDIC_ITER = 16;
localparam integer RBX_RGEN_T_TAPS = 47;
localparam integer RBX_RGEN_T_COEF_W = 18;
localparam integer RBX_RGEN_T_COEF_FRAC = 17;
localparam integer RBX_RGEN_T_FIR_FRAC = 2;
localparam integer RBX_RGEN_T_GAIN_SHIFT = 12;
localparam integer RBX_RGEN_T_CIC_IN_W = 16;
localparam integer RBX_RGEN_T_CIC_GUARD = 4;
localparam integer RBX_RGEN_T_CIC_ORDER = 6;
localparam integer RBX_RGEN_T_CIC_RATE_LOG2 = 3;
// wipe-off sample to the 8 Msps phase, to rng_data, and to rng_data with every group delay
localparam integer RBX_RGEN_T_FRONT_LAT = 72;
localparam integer RBX_RGEN_T_LAT = 101;
localparam integer RBX_RGEN_T_DELAY = 448;

// status words in reset
localparam [32*RBX_RGEN_NSTAT-1:0] RBX_RGEN_STAT_RESET = {32 * RBX_RGEN_NSTAT{1'b0}};
