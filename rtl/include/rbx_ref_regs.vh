// Reference selection (block 0xC, commit group 11), present with CHANNELS = 2 only

localparam integer RBX_REF_NCFG = 1;
localparam integer RBX_REF_NSTAT = 2;
localparam [32*RBX_REF_NCFG-1:0] RBX_REF_CFG_RESET = {32 * RBX_REF_NCFG{1'b0}};

// word 0: policy. This group has no EN bit: its reset value is the fixed policy of channel 0.
localparam integer RBX_REF_W_POLICY = 0;
localparam integer RBX_REF_POLICY_MODE_LSB = 0;
localparam integer RBX_REF_POLICY_MODE_W = 2;
localparam integer RBX_REF_POLICY_PREF = 4;
// MODE values; 3 is refused with PSLVERR and the old value is kept
localparam [1:0] RBX_REF_MODE_CH0 = 2'd0;
localparam [1:0] RBX_REF_MODE_CH1 = 2'd1;
localparam [1:0] RBX_REF_MODE_AUTO = 2'd2;

// status word 0: state
localparam integer RBX_REF_S_STATE = 0;
localparam integer RBX_REF_STATE_ACTIVE = 0;
localparam integer RBX_REF_STATE_LOCK0 = 1;
localparam integer RBX_REF_STATE_LOCK1 = 2;
localparam integer RBX_REF_STATE_MODE_LSB = 4;
localparam integer RBX_REF_STATE_PREF = 6;
// status word 1: changes of the active reference since the core reset, wrapping 32 bits
localparam integer RBX_REF_S_CHANGES = 1;

// status words in reset
localparam [32*RBX_REF_NSTAT-1:0] RBX_REF_STAT_RESET = {32 * RBX_REF_NSTAT{1'b0}};
