// rbx_agc configuration and status words

localparam integer RBX_AGC_NCFG = 8;
localparam integer RBX_AGC_NSTAT = 4;
localparam [32*RBX_AGC_NCFG-1:0] RBX_AGC_CFG_RESET = {32*RBX_AGC_NCFG{1'b0}};

// word 0: control
localparam integer RBX_AGC_W_CTRL = 0;
localparam integer RBX_AGC_CTRL_EN = 0;
