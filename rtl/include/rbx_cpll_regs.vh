// rbx_cpll configuration and status words

localparam integer RBX_CPLL_NCFG = 24;
localparam integer RBX_CPLL_NSTAT = 16;
localparam [32*RBX_CPLL_NCFG-1:0] RBX_CPLL_CFG_RESET = {32*RBX_CPLL_NCFG{1'b0}};

// word 0: control
localparam integer RBX_CPLL_W_CTRL = 0;
localparam integer RBX_CPLL_CTRL_EN = 0;
