// rbx_ddc configuration and status words

localparam integer RBX_DDC_NCFG = 2;
localparam integer RBX_DDC_NSTAT = 4;
localparam [32*RBX_DDC_NCFG-1:0] RBX_DDC_CFG_RESET = {32*RBX_DDC_NCFG{1'b0}};

// word 0: control
localparam integer RBX_DDC_W_CTRL = 0;
localparam integer RBX_DDC_CTRL_EN = 0;
localparam integer RBX_DDC_CTRL_DC_EN = 1;

// word 1: DC removal time constant, 2^SHIFT ADC samples
localparam integer RBX_DDC_W_DC = 1;
localparam integer RBX_DDC_DC_SHIFT_LSB = 0;
localparam integer RBX_DDC_DC_SHIFT_W = 4;

// status words
localparam integer RBX_DDC_S_DC = 0;
localparam integer RBX_DDC_S_SAT_MAIN = 1;
localparam integer RBX_DDC_S_SAT_ACQ = 2;
localparam integer RBX_DDC_S_FULLSCALE = 3;

// DC estimate fraction bits (status word 0 is the estimate in ADC LSB times 2^16)
localparam integer RBX_DDC_DC_FRAC = 16;

// status words in reset
localparam [32*RBX_DDC_NSTAT-1:0] RBX_DDC_STAT_RESET = {32 * RBX_DDC_NSTAT{1'b0}};
