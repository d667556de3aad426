// rbx_dlmod configuration and status words

localparam integer RBX_DLMOD_NCFG = 8;
localparam integer RBX_DLMOD_NSTAT = 2;
localparam [32*RBX_DLMOD_NCFG-1:0] RBX_DLMOD_CFG_RESET = {32*RBX_DLMOD_NCFG{1'b0}};

// word 0: control
localparam integer RBX_DLMOD_W_CTRL = 0;
localparam integer RBX_DLMOD_CTRL_EN = 0;
