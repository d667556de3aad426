// rbx_agc configuration and status words

localparam integer RBX_AGC_NCFG = 8;
localparam integer RBX_AGC_NSTAT = 5;
localparam [32*RBX_AGC_NCFG-1:0] RBX_AGC_CFG_RESET = {32*RBX_AGC_NCFG{1'b0}};

// word 0: control
localparam integer RBX_AGC_W_CTRL = 0;
localparam integer RBX_AGC_CTRL_EN = 0;
localparam integer RBX_AGC_CTRL_FREEZE = 1;

// word 1: averaging window (2^WINDOW samples, 3 to 15) and loop shift
localparam integer RBX_AGC_W_LOOP = 1;
localparam integer RBX_AGC_LOOP_WINDOW_LSB = 0;
localparam integer RBX_AGC_LOOP_WINDOW_W = 4;
localparam integer RBX_AGC_LOOP_SHIFT_LSB = 8;
localparam integer RBX_AGC_LOOP_SHIFT_W = 4;

// word 2: power setpoint, log2 of mean I^2+Q^2, unsigned 6.10
localparam integer RBX_AGC_W_SETPOINT = 2;
localparam integer RBX_AGC_SETPOINT_W = 16;

// word 3: analog gain step, dB per agc_gain LSB, unsigned 1.12
localparam integer RBX_AGC_W_STEP = 3;
localparam integer RBX_AGC_STEP_W = 13;

// word 4: initial and disabled analog gain word
localparam integer RBX_AGC_W_INIT = 4;

// word 5: compensation delay in clocks
localparam integer RBX_AGC_W_DELAY = 5;
localparam integer RBX_AGC_DELAY_W = 12;

// word 6: full-scale count that forces a fast attack (0 = off)
localparam integer RBX_AGC_W_FS_THRESHOLD = 6;
localparam integer RBX_AGC_FS_THRESHOLD_W = 16;

// word 7: fast attack step in dB, unsigned 6.10
localparam integer RBX_AGC_W_ATTACK = 7;
localparam integer RBX_AGC_ATTACK_W = 16;

// status words
localparam integer RBX_AGC_S_STATE = 0;
localparam integer RBX_AGC_S_TOTAL_GAIN = 1;
localparam integer RBX_AGC_S_DIGITAL_GAIN = 2;
localparam integer RBX_AGC_S_POWER = 3;
localparam integer RBX_AGC_S_FULLSCALE = 4;

// status word 0 fields
localparam integer RBX_AGC_STATE_WORD_LSB = 0;
localparam integer RBX_AGC_STATE_RUN = 8;
localparam integer RBX_AGC_STATE_FAST = 9;
localparam integer RBX_AGC_STATE_PENDING = 10;
localparam integer RBX_AGC_STATE_GAIN_LIMIT = 11;
localparam integer RBX_AGC_STATE_DIGITAL_LIMIT = 12;
localparam integer RBX_AGC_STATE_WORD_LIMIT = 13;

// gain and power formats: log2 of amplitude with 16 fraction bits, log2 of power with 10
localparam integer RBX_AGC_GAIN_FRAC = 16;
localparam integer RBX_AGC_LOG_FRAC = 10;

// shortest compensation delay the digital gain path can meet, in clocks
localparam integer RBX_AGC_DELAY_MIN = 3;

// status words in reset
localparam [32*RBX_AGC_NSTAT-1:0] RBX_AGC_STAT_RESET =
    {32 * RBX_AGC_NSTAT{1'b0}} | (1 << (32 * RBX_AGC_S_STATE + RBX_AGC_STATE_WORD_LIMIT));
