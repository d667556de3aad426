// rbx_ddc configuration and status words

localparam integer RBX_DDC_NCFG = 2;
localparam integer RBX_DDC_NSTAT = 4;
localparam [32*RBX_DDC_NCFG-1:0] RBX_DDC_CFG_RESET = {32*RBX_DDC_NCFG{1'b0}};

// word 0: control
localparam integer RBX_DDC_W_CTRL = 0;
localparam integer RBX_DDC_CTRL_EN = 0;
