// Suppressed-carrier telecommand front end: widths and constants

// streams
localparam integer RBX_SCTC_IQ_W = 16;
localparam integer RBX_SCTC_FRAC_W = 2;
localparam integer RBX_SCTC_FILT_W = RBX_SCTC_IQ_W + RBX_SCTC_FRAC_W;

// symbol word and decimation
localparam integer RBX_SCTC_SYM_W = 32;
localparam integer RBX_SCTC_K_W = 3;
localparam integer RBX_SCTC_K_MAX = 6;

// Lower band edges of the symbol word. Rs = word x 64 MHz / 2^32 and r = 2^29 / (2^k word), so
// band k holds the words from ceil(2^29 / (8.0032 x 2^k)) up to the edge of band k - 1.
localparam [31:0] RBX_SCTC_KEDGE_0 = 32'd67082032;
localparam [31:0] RBX_SCTC_KEDGE_1 = 32'd33541016;
localparam [31:0] RBX_SCTC_KEDGE_2 = 32'd16770508;
localparam [31:0] RBX_SCTC_KEDGE_3 = 32'd8385254;
localparam [31:0] RBX_SCTC_KEDGE_4 = 32'd4192627;
localparam [31:0] RBX_SCTC_KEDGE_5 = 32'd2096314;

// halfband cascade: the DDC's HB1, four side coefficients in units of 2^-17
localparam integer RBX_SCTC_HB_COUNT = 4;
localparam integer RBX_SCTC_HB_COEF_W = 18;
localparam integer RBX_SCTC_HB_COEF_FRAC = 17;

// low-pass FIR, 19 taps in units of 2^-10
localparam integer RBX_SCTC_LPF_TAPS = 19;
localparam integer RBX_SCTC_LPF_FRAC = 10;

// Farrow interpolator and symbol NCO. The NCO holds the time of the next output in input
// samples, 2 integer and 32 fraction bits. Its step 2^64 / (word x 2^(k+5)) is r / 4 in the same
// units and comes from a 65-step serial division.
localparam integer RBX_SCTC_FAR_FRAC_W = 32;
localparam integer RBX_SCTC_FAR_ACC_W = 34;
localparam integer RBX_SCTC_FAR_STEP_W = 34;
localparam integer RBX_SCTC_FAR_CORR_W = 24;
localparam integer RBX_SCTC_FAR_SHIFT = 5;
localparam integer RBX_SCTC_FAR_DIV_STEPS = 65;
localparam integer RBX_SCTC_FAR_MU_W = 16;
localparam integer RBX_SCTC_FAR_GUARD = 2;
localparam integer RBX_SCTC_FAR_MUL_STAGES = 4;

// SRRC matched filter: 49 taps at 4 samples a symbol, 12-bit taps in units of 2^-12, computed as
// 25 symmetric pairs on two multipliers a rail in 13 steps
localparam integer RBX_SCTC_MF_HALF = 24;
localparam integer RBX_SCTC_MF_DEPTH = 2 * RBX_SCTC_MF_HALF + 2;
localparam integer RBX_SCTC_MF_MID = 2;
localparam integer RBX_SCTC_MF_STEPS = 13;
localparam integer RBX_SCTC_MF_INDEX_W = 5;
localparam integer RBX_SCTC_MF_COEF_W = 12;
localparam integer RBX_SCTC_MF_COEF_FRAC = 12;
localparam integer RBX_SCTC_MF_MUL_STAGES = 3;

// Gardner detector: 20-bit error in units of 2^17 square LSB of the stream
localparam integer RBX_SCTC_TED_DROP = 17;
localparam integer RBX_SCTC_TED_W = 20;

// Costas loop and FLL. The phase error and the FLL error are signed 24 bits in units of 2^-16 rad.
// The frequency integrator holds the carrier word with 32 fraction bits and the rate integrator
// the word per symbol with 32 fraction bits. Symbol rails normalized by the amplitude estimate have
// 16 fraction bits, and the FLL works on them with 12 fraction bits in 16-bit words.
localparam integer RBX_SCTC_CL_WORD_W = 40;
localparam integer RBX_SCTC_CL_FRAC_W = 32;
localparam integer RBX_SCTC_CL_F_W = RBX_SCTC_CL_WORD_W + RBX_SCTC_CL_FRAC_W;
localparam integer RBX_SCTC_CL_R_W = 56;
localparam integer RBX_SCTC_CL_RATE_DROP = 16;
localparam integer RBX_SCTC_CL_ERR_W = 24;
localparam integer RBX_SCTC_CL_FLL_W = 16;
localparam integer RBX_SCTC_CL_FLL_FRAC = 12;
localparam integer RBX_SCTC_CL_COEF_W = 22;
localparam integer RBX_SCTC_CL_RECIP_W = 25;
localparam integer RBX_SCTC_CL_NORM_W = 5;
// the normalized rail is I R 2^(n - 25), and n above 25 acts as 25
localparam integer RBX_SCTC_CL_NORM_BASE = 25;
// cross product of the squared (BPSK) or fourth-powered (QPSK) symbols to the FLL error
localparam integer RBX_SCTC_CL_FLL_DROP_BPSK = 9;
localparam integer RBX_SCTC_CL_FLL_DROP_QPSK = 14;
localparam integer RBX_SCTC_CL_STEPS = 33;

// Symbol lock, amplitude, Eb/N0 and soft bits. The amplitude has 8 fraction bits over the AGC
// output, that is 6 over the 18-bit stream. Squares of the AGC output drop 8 bits before the
// window's power sum, and the QPSK fourth-power terms take s and u rounded by 2^17.
localparam integer RBX_SCTC_AMP_W = 24;
localparam integer RBX_SCTC_AMP_UP = 6;
localparam integer RBX_SCTC_AMP_MIN = 64;
localparam integer RBX_SCTC_LOCK_WIN_MIN = 4;
localparam integer RBX_SCTC_LOCK_WIN_MAX = 12;
localparam integer RBX_SCTC_EBN0_WIN_MIN = 4;
localparam integer RBX_SCTC_EBN0_WIN_MAX = 12;
localparam integer RBX_SCTC_LOCK_SUM_W = 52;
localparam integer RBX_SCTC_QUAD_DROP = 17;
localparam integer RBX_SCTC_MEAN_DROP = 5;
localparam integer RBX_SCTC_POWER_DROP = 8;
localparam integer RBX_SCTC_POWER_SUM_W = 48;
localparam integer RBX_SCTC_LOCK_MUL_W = 34;
localparam integer RBX_SCTC_LOCK_STEPS = 31;
localparam integer RBX_SCTC_S1_W = 30;
localparam integer RBX_SCTC_S2_W = 47;
localparam integer RBX_SCTC_EBN0_X_W = 60;
localparam integer RBX_SCTC_EBN0_W = 16;
localparam integer RBX_SCTC_SOFT_W = 6;
localparam integer RBX_SCTC_SOFT_UP = 9;
localparam integer RBX_SCTC_SOFT_MAX = 31;

// Timing loop filter. Gains are m 2^(16 - s) correction LSB per error LSB, with a 16-bit mantissa
// and a 6-bit shift. The integrator and both terms carry 16 fraction bits below the correction
// LSB, so their 40 bits span the correction's 24.
localparam integer RBX_SCTC_TL_MANT_W = 16;
localparam integer RBX_SCTC_TL_SHIFT_W = 6;
localparam integer RBX_SCTC_TL_GAIN_EXP = 16;
localparam integer RBX_SCTC_TL_FRAC = 16;
localparam integer RBX_SCTC_TL_ACC_W = RBX_SCTC_FAR_CORR_W + RBX_SCTC_TL_FRAC;
localparam integer RBX_SCTC_TL_MUL_STAGES = 4;
localparam integer RBX_SCTC_TL_LATENCY = 10;
localparam integer RBX_SCTC_TL_SPACING = 6;
