// Register map: unit blocks, system registers, commit groups and flags

// unit blocks (64 words each: config words 0..31, status words 32..63)
localparam integer RBX_BLOCK_AW = 8;
localparam integer RBX_STAT_OFFSET = 32;
localparam [3:0] RBX_BLK_SYS = 4'h0;
localparam [3:0] RBX_BLK_DDC = 4'h1;
localparam [3:0] RBX_BLK_AGC = 4'h2;
localparam [3:0] RBX_BLK_ACQ = 4'h3;
localparam [3:0] RBX_BLK_CPLL = 4'h4;
localparam [3:0] RBX_BLK_XNCO = 4'h5;
localparam [3:0] RBX_BLK_TCD = 4'h6;
localparam [3:0] RBX_BLK_RACQ = 4'h7;
localparam [3:0] RBX_BLK_RDLL = 4'h8;
localparam [3:0] RBX_BLK_RGEN = 4'h9;
localparam [3:0] RBX_BLK_DLMOD = 4'hA;
localparam [3:0] RBX_BLK_MEAS = 4'hB;
localparam [3:0] RBX_BLK_REF = 4'hC;

// Channel-1 space: paddr[12] set. It repeats channel 0's receiver pages (blocks DDC, AGC, ACQ,
// CPLL and TCD) and, in block 0, COMMIT, FLAGS, IRQ_EN and IRQ_STATUS for channel 1's groups and
// flags at channel 0's bit positions. Every other word of it is reserved. With CHANNELS = 1 all of
// it is reserved.
localparam integer RBX_CH1_PAGE_BIT = 12;
localparam [12:0] RBX_CH1_OFFSET = 13'h1000;

// system registers (byte addresses)
localparam [11:0] RBX_SYS_ID = 12'h000;
localparam [11:0] RBX_SYS_COMMIT = 12'h004;
localparam [11:0] RBX_SYS_FLAGS = 12'h008;
localparam [11:0] RBX_SYS_IRQ_EN = 12'h00C;
localparam [11:0] RBX_SYS_IRQ_STATUS = 12'h010;
localparam [11:0] RBX_SYS_SCRATCH = 12'h014;
localparam [11:0] RBX_SYS_STATUS = 12'h018;
// channel reset bits, register-file domain (bit 1 reads 0 and ignores writes with CHANNELS = 1)
localparam [11:0] RBX_SYS_CHAN_RESET = 12'h01C;

// STATUS register fields
localparam integer RBX_STATUS_CORE_RESET = 0;

// ID register fields
localparam integer RBX_ID_BUILD_LSB = 0;
localparam integer RBX_ID_BUILD_W = 2;
localparam integer RBX_ID_VERSION_LSB = 8;
localparam integer RBX_ID_MAGIC_LSB = 16;
localparam integer RBX_ID_CHANNELS_LSB = 4;
localparam integer RBX_ID_CHANNELS_W = 2;

// commit groups (bit positions in COMMIT)
localparam integer RBX_GRP_N = 12;
localparam integer RBX_GRP_DDC = 0;
localparam integer RBX_GRP_AGC = 1;
localparam integer RBX_GRP_ACQ = 2;
localparam integer RBX_GRP_CPLL = 3;
localparam integer RBX_GRP_XNCO = 4;
localparam integer RBX_GRP_TCD = 5;
localparam integer RBX_GRP_RACQ = 6;
localparam integer RBX_GRP_RDLL = 7;
localparam integer RBX_GRP_RGEN = 8;
localparam integer RBX_GRP_DLMOD = 9;
localparam integer RBX_GRP_MEAS = 10;
// reference policy, only with CHANNELS = 2
localparam integer RBX_GRP_REF = 11;

// sticky event flags (bit positions in FLAGS and IRQ_EN)
localparam integer RBX_FLAG_N = 23;
localparam integer RBX_FLAG_AGC_FULLSCALE = 0;
localparam integer RBX_FLAG_AGC_SAT = 1;
localparam integer RBX_FLAG_ACQ_DONE = 2;
localparam integer RBX_FLAG_ACQ_FAIL = 3;
localparam integer RBX_FLAG_CPLL_LOCK = 4;
localparam integer RBX_FLAG_CPLL_LOSS = 5;
localparam integer RBX_FLAG_CPLL_TIMEOUT = 6;
localparam integer RBX_FLAG_CPLL_FALSE_LOCK = 7;
localparam integer RBX_FLAG_CPLL_SAT = 8;
localparam integer RBX_FLAG_DDC_SAT = 9;
localparam integer RBX_FLAG_TCD_LOCK = 10;
localparam integer RBX_FLAG_TCD_LOSS = 11;
localparam integer RBX_FLAG_TCD_FIFO_OVF = 12;
localparam integer RBX_FLAG_TCD_SAT = 13;
localparam integer RBX_FLAG_RACQ_DONE = 14;
localparam integer RBX_FLAG_RACQ_FAIL = 15;
localparam integer RBX_FLAG_RDLL_LOCK = 16;
localparam integer RBX_FLAG_RDLL_LOSS = 17;
localparam integer RBX_FLAG_RDLL_SAT = 18;
localparam integer RBX_FLAG_MEAS_LATCH = 19;
localparam integer RBX_FLAG_MEAS_OVERRUN = 20;
localparam integer RBX_FLAG_RACQ_SAT = 21;
// a change of the active reference, only with CHANNELS = 2
localparam integer RBX_FLAG_REF_CHANGE = 22;
// the flags of one receiver channel, the only bits of channel 1's FLAGS
localparam [RBX_FLAG_N-1:0] RBX_FLAG_RX_MASK = 23'h003FFF;
