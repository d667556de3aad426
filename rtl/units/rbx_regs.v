// APB4 register file with a shadow and committed copy for every unit's configuration.
//
// Accesses complete with zero wait states. The request is decoded from the bus in every clock and
// registered, so the access phase works from flops that were set in the setup phase, and no path
// runs from the APB inputs through the decode to prdata or pslverr. Every error case is known
// before anything is written, so a refused access never changes state. Event pulses from the units
// are kept sticky in FLAGS, and irq is a flop that follows FLAGS & IRQ_EN on the same edge as the
// flags themselves. With CHANNELS = 2 the pages at paddr[12] hold the second receive chain's
// groups and its own COMMIT, FLAGS and IRQ_EN, and block 0xC holds the reference policy.
module rbx_regs (
    clk,
    apb_rst_n,
    apb_live,
    core_live,
    chan_live,
    paddr,
    psel,
    penable,
    pwrite,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    evt,
    irq,
    ddc_cfg_shadow,
    ddc_cfg_committed,
    ddc_cfg_pending,
    ddc_cfg_ack,
    ddc_stat_data,
    agc_cfg_shadow,
    agc_cfg_committed,
    agc_cfg_pending,
    agc_cfg_ack,
    agc_stat_data,
    acq_cfg_shadow,
    acq_cfg_committed,
    acq_cfg_pending,
    acq_cfg_ack,
    acq_stat_data,
    cpll_cfg_shadow,
    cpll_cfg_committed,
    cpll_cfg_pending,
    cpll_cfg_ack,
    cpll_stat_data,
    xnco_cfg_shadow,
    xnco_cfg_committed,
    xnco_cfg_pending,
    xnco_cfg_ack,
    xnco_stat_data,
    racq_cfg_shadow,
    racq_cfg_committed,
    racq_cfg_pending,
    racq_cfg_ack,
    racq_stat_data,
    rdll_cfg_shadow,
    rdll_cfg_committed,
    rdll_cfg_pending,
    rdll_cfg_ack,
    rdll_stat_data,
    rgen_cfg_shadow,
    rgen_cfg_committed,
    rgen_cfg_pending,
    rgen_cfg_ack,
    rgen_stat_data,
    tcd_cfg_shadow,
    tcd_cfg_committed,
    tcd_cfg_pending,
    tcd_cfg_ack,
    tcd_stat_data,
    dlmod_cfg_shadow,
    dlmod_cfg_committed,
    dlmod_cfg_pending,
    dlmod_cfg_ack,
    dlmod_stat_data,
    meas_cfg_shadow,
    meas_cfg_committed,
    meas_cfg_pending,
    meas_cfg_ack,
    meas_stat_data,
    meas_stat_rd,
    meas_stat_rd_index,
    ddc1_cfg_shadow,
    ddc1_cfg_committed,
    ddc1_cfg_pending,
    ddc1_cfg_ack,
    ddc1_stat_data,
    agc1_cfg_shadow,
    agc1_cfg_committed,
    agc1_cfg_pending,
    agc1_cfg_ack,
    agc1_stat_data,
    acq1_cfg_shadow,
    acq1_cfg_committed,
    acq1_cfg_pending,
    acq1_cfg_ack,
    acq1_stat_data,
    cpll1_cfg_shadow,
    cpll1_cfg_committed,
    cpll1_cfg_pending,
    cpll1_cfg_ack,
    cpll1_stat_data,
    tcd1_cfg_shadow,
    tcd1_cfg_committed,
    tcd1_cfg_pending,
    tcd1_cfg_ack,
    tcd1_stat_data,
    ref_cfg_shadow,
    ref_cfg_committed,
    ref_cfg_pending,
    ref_cfg_ack,
    ref_stat_data,
    evt1,
    chan_reset
);

  parameter integer BUILD = 0;
  parameter integer CHANNELS = 1;

  // verilator lint_off UNUSEDPARAM
  // the shared include files define more names than this module uses
  `include "rbx_defs.vh"
  `include "rbx_regmap.vh"
  `include "rbx_ddc_regs.vh"
  `include "rbx_agc_regs.vh"
  `include "rbx_acq_regs.vh"
  `include "rbx_cpll_regs.vh"
  `include "rbx_xnco_regs.vh"
  `include "rbx_racq_regs.vh"
  `include "rbx_rdll_regs.vh"
  `include "rbx_rgen_regs.vh"
  `include "rbx_tcd_regs.vh"
  `include "rbx_dlmod_regs.vh"
  `include "rbx_meas_regs.vh"
  `include "rbx_ref_regs.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire apb_rst_n;
  input wire apb_live;
  input wire core_live;
  // status words of each channel's groups are live
  input wire [1:0] chan_live;

  input wire [RBX_APB_AW-1:0] paddr;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [RBX_APB_DW-1:0] pwdata;
  input wire [RBX_APB_DW/8-1:0] pstrb;
  // verilator lint_off UNUSEDSIGNAL
  // pprot carries no meaning for this register file
  input wire [2:0] pprot;
  // verilator lint_on UNUSEDSIGNAL
  output wire [RBX_APB_DW-1:0] prdata;
  output wire pready;
  output wire pslverr;

  input wire [RBX_FLAG_N-1:0] evt;
  output wire irq;

  output wire [32*RBX_DDC_NCFG-1:0] ddc_cfg_shadow;
  output wire [32*RBX_DDC_NCFG-1:0] ddc_cfg_committed;
  output wire ddc_cfg_pending;
  input wire ddc_cfg_ack;
  input wire [32*RBX_DDC_NSTAT-1:0] ddc_stat_data;

  output wire [32*RBX_AGC_NCFG-1:0] agc_cfg_shadow;
  output wire [32*RBX_AGC_NCFG-1:0] agc_cfg_committed;
  output wire agc_cfg_pending;
  input wire agc_cfg_ack;
  input wire [32*RBX_AGC_NSTAT-1:0] agc_stat_data;

  output wire [32*RBX_ACQ_NCFG-1:0] acq_cfg_shadow;
  output wire [32*RBX_ACQ_NCFG-1:0] acq_cfg_committed;
  output wire acq_cfg_pending;
  input wire acq_cfg_ack;
  input wire [32*RBX_ACQ_NSTAT-1:0] acq_stat_data;

  output wire [32*RBX_CPLL_NCFG-1:0] cpll_cfg_shadow;
  output wire [32*RBX_CPLL_NCFG-1:0] cpll_cfg_committed;
  output wire cpll_cfg_pending;
  input wire cpll_cfg_ack;
  input wire [32*RBX_CPLL_NSTAT-1:0] cpll_stat_data;

  output wire [32*RBX_XNCO_NCFG-1:0] xnco_cfg_shadow;
  output wire [32*RBX_XNCO_NCFG-1:0] xnco_cfg_committed;
  output wire xnco_cfg_pending;
  input wire xnco_cfg_ack;
  input wire [32*RBX_XNCO_NSTAT-1:0] xnco_stat_data;

  output wire [32*RBX_RACQ_NCFG-1:0] racq_cfg_shadow;
  output wire [32*RBX_RACQ_NCFG-1:0] racq_cfg_committed;
  output wire racq_cfg_pending;
  input wire racq_cfg_ack;
  input wire [32*RBX_RACQ_NSTAT-1:0] racq_stat_data;

  output wire [32*RBX_RDLL_NCFG-1:0] rdll_cfg_shadow;
  output wire [32*RBX_RDLL_NCFG-1:0] rdll_cfg_committed;
  output wire rdll_cfg_pending;
  input wire rdll_cfg_ack;
  input wire [32*RBX_RDLL_NSTAT-1:0] rdll_stat_data;

  output wire [32*RBX_RGEN_NCFG-1:0] rgen_cfg_shadow;
  output wire [32*RBX_RGEN_NCFG-1:0] rgen_cfg_committed;
  output wire rgen_cfg_pending;
  input wire rgen_cfg_ack;
  input wire [32*RBX_RGEN_NSTAT-1:0] rgen_stat_data;

  output wire [32*RBX_TCD_NCFG-1:0] tcd_cfg_shadow;
  output wire [32*RBX_TCD_NCFG-1:0] tcd_cfg_committed;
  output wire tcd_cfg_pending;
  input wire tcd_cfg_ack;
  input wire [32*RBX_TCD_NSTAT-1:0] tcd_stat_data;

  output wire [32*RBX_DLMOD_NCFG-1:0] dlmod_cfg_shadow;
  output wire [32*RBX_DLMOD_NCFG-1:0] dlmod_cfg_committed;
  output wire dlmod_cfg_pending;
  input wire dlmod_cfg_ack;
  input wire [32*RBX_DLMOD_NSTAT-1:0] dlmod_stat_data;

  output wire [32*RBX_MEAS_NCFG-1:0] meas_cfg_shadow;
  output wire [32*RBX_MEAS_NCFG-1:0] meas_cfg_committed;
  output wire meas_cfg_pending;
  input wire meas_cfg_ack;
  input wire [32*RBX_MEAS_NSTAT-1:0] meas_stat_data;
  // status-read strobe of the MEAS block, for its snapshot read tracking
  output wire meas_stat_rd;
  output wire [4:0] meas_stat_rd_index;

  // second receive chain, at paddr[12]
  output wire [32*RBX_DDC_NCFG-1:0] ddc1_cfg_shadow;
  output wire [32*RBX_DDC_NCFG-1:0] ddc1_cfg_committed;
  output wire ddc1_cfg_pending;
  input wire ddc1_cfg_ack;
  input wire [32*RBX_DDC_NSTAT-1:0] ddc1_stat_data;

  output wire [32*RBX_AGC_NCFG-1:0] agc1_cfg_shadow;
  output wire [32*RBX_AGC_NCFG-1:0] agc1_cfg_committed;
  output wire agc1_cfg_pending;
  input wire agc1_cfg_ack;
  input wire [32*RBX_AGC_NSTAT-1:0] agc1_stat_data;

  output wire [32*RBX_ACQ_NCFG-1:0] acq1_cfg_shadow;
  output wire [32*RBX_ACQ_NCFG-1:0] acq1_cfg_committed;
  output wire acq1_cfg_pending;
  input wire acq1_cfg_ack;
  input wire [32*RBX_ACQ_NSTAT-1:0] acq1_stat_data;

  output wire [32*RBX_CPLL_NCFG-1:0] cpll1_cfg_shadow;
  output wire [32*RBX_CPLL_NCFG-1:0] cpll1_cfg_committed;
  output wire cpll1_cfg_pending;
  input wire cpll1_cfg_ack;
  input wire [32*RBX_CPLL_NSTAT-1:0] cpll1_stat_data;

  output wire [32*RBX_TCD_NCFG-1:0] tcd1_cfg_shadow;
  output wire [32*RBX_TCD_NCFG-1:0] tcd1_cfg_committed;
  output wire tcd1_cfg_pending;
  input wire tcd1_cfg_ack;
  input wire [32*RBX_TCD_NSTAT-1:0] tcd1_stat_data;

  // reference policy, block 0xC
  output wire [32*RBX_REF_NCFG-1:0] ref_cfg_shadow;
  output wire [32*RBX_REF_NCFG-1:0] ref_cfg_committed;
  output wire ref_cfg_pending;
  input wire ref_cfg_ack;
  input wire [32*RBX_REF_NSTAT-1:0] ref_stat_data;

  // channel 1's events, at channel 0's bit positions
  input wire [RBX_FLAG_N-1:0] evt1;
  output wire [1:0] chan_reset;

  localparam integer WORD_W = RBX_APB_DW;
  localparam integer GRP_N = RBX_GRP_N;
  localparam integer SLOT_N = 2 * RBX_GRP_N;
  localparam integer INDEX_W = 5;
  localparam [RBX_APB_DW/8-1:0] STRB_ALL = {RBX_APB_DW / 8{1'b1}};
  localparam DUAL = (CHANNELS == 2);

  // MEAS and RGEN STATE carry the build number in reset too
  localparam [32*RBX_MEAS_NSTAT-1:0] MEAS_STAT_RESET = RBX_MEAS_STAT_RESET |
      ({{32 * RBX_MEAS_NSTAT - 2{1'b0}}, BUILD[1:0]} <<
      (32 * RBX_MEAS_S_STATE + RBX_MEAS_STATE_BUILD_LSB));
  localparam [32*RBX_RGEN_NSTAT-1:0] RGEN_STAT_RESET = RBX_RGEN_STAT_RESET |
      ({{32 * RBX_RGEN_NSTAT - 2{1'b0}}, BUILD[1:0]} <<
      (32 * RBX_RGEN_S_STATE + RBX_RGEN_STATE_BUILD_LSB));

  // system word offsets
  localparam [5:0] SYS_W_ID = RBX_SYS_ID[7:2];
  localparam [5:0] SYS_W_COMMIT = RBX_SYS_COMMIT[7:2];
  localparam [5:0] SYS_W_FLAGS = RBX_SYS_FLAGS[7:2];
  localparam [5:0] SYS_W_IRQ_EN = RBX_SYS_IRQ_EN[7:2];
  localparam [5:0] SYS_W_IRQ_STATUS = RBX_SYS_IRQ_STATUS[7:2];
  localparam [5:0] SYS_W_SCRATCH = RBX_SYS_SCRATCH[7:2];
  localparam [5:0] SYS_W_STATUS = RBX_SYS_STATUS[7:2];
  localparam [5:0] SYS_W_CHAN_RESET = RBX_SYS_CHAN_RESET[7:2];

  // groups with a unit in this release, and groups of this build
  localparam [GRP_N-1:0] GRP_ONE = {{GRP_N - 1{1'b0}}, 1'b1};
  localparam [GRP_N-1:0] GRP_BUILT = (GRP_ONE << RBX_GRP_DDC) | (GRP_ONE << RBX_GRP_AGC) |
      (GRP_ONE << RBX_GRP_ACQ) | (GRP_ONE << RBX_GRP_CPLL) | (GRP_ONE << RBX_GRP_XNCO) |
      (GRP_ONE << RBX_GRP_RACQ) | (GRP_ONE << RBX_GRP_RDLL) | (GRP_ONE << RBX_GRP_RGEN) |
      (GRP_ONE << RBX_GRP_DLMOD) | (GRP_ONE << RBX_GRP_MEAS) | (GRP_ONE << RBX_GRP_TCD) |
      (GRP_ONE << RBX_GRP_REF);
  localparam [GRP_N-1:0] GRP_DOWNLINK = (GRP_ONE << RBX_GRP_XNCO) | (GRP_ONE << RBX_GRP_RGEN) |
      (GRP_ONE << RBX_GRP_DLMOD);
  localparam [GRP_N-1:0] GRP_RANGING = (GRP_ONE << RBX_GRP_RACQ) | (GRP_ONE << RBX_GRP_RDLL);
  localparam [GRP_N-1:0] GRP_REF_ONLY = GRP_ONE << RBX_GRP_REF;
  localparam [GRP_N-1:0] GRP_IN_BUILD = ((BUILD == RBX_BUILD_REGEN) ? {GRP_N{1'b1}} :
      (BUILD == RBX_BUILD_TRANSP) ? ~GRP_RANGING : ~(GRP_RANGING | GRP_DOWNLINK)) &
      (DUAL ? {GRP_N{1'b1}} : ~GRP_REF_ONLY);
  localparam [GRP_N-1:0] GRP_PRESENT = GRP_BUILT & GRP_IN_BUILD;

  // the receiver groups, the only ones of channel 1
  localparam [GRP_N-1:0] GRP_RX = (GRP_ONE << RBX_GRP_DDC) | (GRP_ONE << RBX_GRP_AGC) |
      (GRP_ONE << RBX_GRP_ACQ) | (GRP_ONE << RBX_GRP_CPLL) | (GRP_ONE << RBX_GRP_TCD);
  localparam [GRP_N-1:0] CH1_PRESENT = DUAL ? GRP_RX : {GRP_N{1'b0}};

  // slots 0 to GRP_N-1 are channel 0's groups, GRP_N up are channel 1's at the same bits
  localparam [SLOT_N-1:0] SLOT_BUILT = {GRP_RX, GRP_BUILT};
  localparam [SLOT_N-1:0] SLOT_PRESENT = {CH1_PRESENT, GRP_PRESENT};

  // flag bits of each channel's FLAGS
  localparam [RBX_FLAG_N-1:0] FLAG_ONE = {{RBX_FLAG_N - 1{1'b0}}, 1'b1};
  localparam [RBX_FLAG_N-1:0] FLAG0_MASK = DUAL ? {RBX_FLAG_N{1'b1}} :
      ~(FLAG_ONE << RBX_FLAG_REF_CHANGE);
  localparam [RBX_FLAG_N-1:0] FLAG1_MASK = DUAL ? RBX_FLAG_RX_MASK : {RBX_FLAG_N{1'b0}};
  localparam [1:0] CHAN_MASK = DUAL ? 2'b11 : 2'b01;

  localparam [31:0] ID_WORD = ({16'd0, RBX_ID_MAGIC} << RBX_ID_MAGIC_LSB)
      | ({24'd0, RBX_ID_VERSION} << RBX_ID_VERSION_LSB)
      | ({{32 - RBX_ID_BUILD_W{1'b0}}, BUILD[RBX_ID_BUILD_W-1:0]} << RBX_ID_BUILD_LSB)
      | ({{32 - RBX_ID_CHANNELS_W{1'b0}}, CHANNELS[RBX_ID_CHANNELS_W-1:0]} << RBX_ID_CHANNELS_LSB);

  localparam integer XNCO_MN_MSB = RBX_XNCO_MN_LSB + RBX_MN_W - 1;
  localparam integer SETTLE_MSB = RBX_CPLL_SETTLE_LSB + RBX_CPLL_SETTLE_W - 1;
  localparam integer RCLK_MSB = RBX_RDLL_CTRL_RCLK_LSB + RBX_RDLL_SEL_W - 1;
  localparam integer MODE_MSB = RBX_REF_POLICY_MODE_LSB + RBX_REF_POLICY_MODE_W - 1;

  // request decode, from the bus alone
  wire page1 = paddr[RBX_CH1_PAGE_BIT];
  wire [3:0] addr_block = paddr[RBX_CH1_PAGE_BIT-1:RBX_BLOCK_AW];
  wire [5:0] addr_word = paddr[RBX_BLOCK_AW-1:2];
  wire addr_stat = addr_word >= RBX_STAT_OFFSET[5:0];
  wire [INDEX_W-1:0] addr_index = addr_word[INDEX_W-1:0];
  wire addr_misaligned = |paddr[1:0];
  wire strobe_bad = pwrite & (pstrb != STRB_ALL);

  wire block_sys = addr_block == RBX_BLK_SYS;
  wire block_unit = (addr_block != RBX_BLK_SYS) && (addr_block <= RBX_BLK_REF);
  wire [3:0] unit_group = addr_block - 4'd1;

  // group instances, written from the bus and read through the registered index
  reg [INDEX_W-1:0] req_index_q;
  wire [SLOT_N-1:0] grp_wr_en;
  wire [SLOT_N-1:0] grp_commit_set;
  wire [SLOT_N-1:0] grp_pending;
  wire [SLOT_N-1:0] grp_cfg_valid;
  wire [SLOT_N-1:0] grp_stat_valid;
  wire [WORD_W*SLOT_N-1:0] grp_rd_cfg;
  wire [WORD_W*SLOT_N-1:0] grp_rd_stat;

  rbx_regs_group #(
      .NCFG(RBX_DDC_NCFG),
      .NSTAT(RBX_DDC_NSTAT),
      .CFG_RESET(RBX_DDC_CFG_RESET),
      .STAT_RESET(RBX_DDC_STAT_RESET),
      .PRESENT(GRP_PRESENT[RBX_GRP_DDC])
  ) u_group_ddc (
      .clk(clk),
      .rst_n(apb_rst_n),
      .core_live(core_live),
      .apb_live(apb_live),
      .stat_live(chan_live[0]),
      .wr_en(grp_wr_en[RBX_GRP_DDC]),
      .wr_index(addr_index),
      .wr_data(pwdata),
      .commit_set(grp_commit_set[RBX_GRP_DDC]),
      .rd_index(req_index_q),
      .rd_cfg_data(grp_rd_cfg[WORD_W*RBX_GRP_DDC+:WORD_W]),
      .rd_stat_data(grp_rd_stat[WORD_W*RBX_GRP_DDC+:WORD_W]),
      .cfg_index_valid(grp_cfg_valid[RBX_GRP_DDC]),
      .stat_index_valid(grp_stat_valid[RBX_GRP_DDC]),
      .cfg_shadow(ddc_cfg_shadow),
      .cfg_committed(ddc_cfg_committed),
      .cfg_pending(grp_pending[RBX_GRP_DDC]),
      .cfg_ack(ddc_cfg_ack),
      .stat_data(ddc_stat_data)
  );

  rbx_regs_group #(
      .NCFG(RBX_AGC_NCFG),
      .NSTAT(RBX_AGC_NSTAT),
      .CFG_RESET(RBX_AGC_CFG_RESET),
      .STAT_RESET(RBX_AGC_STAT_RESET),
      .PRESENT(GRP_PRESENT[RBX_GRP_AGC])
  ) u_group_agc (
      .clk(clk),
      .rst_n(apb_rst_n),
      .core_live(core_live),
      .apb_live(apb_live),
      .stat_live(chan_live[0]),
      .wr_en(grp_wr_en[RBX_GRP_AGC]),
      .wr_index(addr_index),
      .wr_data(pwdata),
      .commit_set(grp_commit_set[RBX_GRP_AGC]),
      .rd_index(req_index_q),
      .rd_cfg_data(grp_rd_cfg[WORD_W*RBX_GRP_AGC+:WORD_W]),
      .rd_stat_data(grp_rd_stat[WORD_W*RBX_GRP_AGC+:WORD_W]),
      .cfg_index_valid(grp_cfg_valid[RBX_GRP_AGC]),
      .stat_index_valid(grp_stat_valid[RBX_GRP_AGC]),
      .cfg_shadow(agc_cfg_shadow),
      .cfg_committed(agc_cfg_committed),
      .cfg_pending(grp_pending[RBX_GRP_AGC]),
      .cfg_ack(agc_cfg_ack),
      .stat_data(agc_stat_data)
  );

  rbx_regs_group #(
      .NCFG(RBX_ACQ_NCFG),
      .NSTAT(RBX_ACQ_NSTAT),
      .CFG_RESET(RBX_ACQ_CFG_RESET),
      .STAT_RESET(RBX_ACQ_STAT_RESET),
      .PRESENT(GRP_PRESENT[RBX_GRP_ACQ])
  ) u_group_acq (
      .clk(clk),
      .rst_n(apb_rst_n),
      .core_live(core_live),
      .apb_live(apb_live),
      .stat_live(chan_live[0]),
      .wr_en(grp_wr_en[RBX_GRP_ACQ]),
      .wr_index(addr_index),
      .wr_data(pwdata),
      .commit_set(grp_commit_set[RBX_GRP_ACQ]),
      .rd_index(req_index_q),
      .rd_cfg_data(grp_rd_cfg[WORD_W*RBX_GRP_ACQ+:WORD_W]),
      .rd_stat_data(grp_rd_stat[WORD_W*RBX_GRP_ACQ+:WORD_W]),
      .cfg_index_valid(grp_cfg_valid[RBX_GRP_ACQ]),
      .stat_index_valid(grp_stat_valid[RBX_GRP_ACQ]),
      .cfg_shadow(acq_cfg_shadow),
      .cfg_committed(acq_cfg_committed),
      .cfg_pending(grp_pending[RBX_GRP_ACQ]),
      .cfg_ack(acq_cfg_ack),
      .stat_data(acq_stat_data)
  );

  rbx_regs_group #(
      .NCFG(RBX_CPLL_NCFG),
      .NSTAT(RBX_CPLL_NSTAT),
      .CFG_RESET(RBX_CPLL_CFG_RESET),
      .STAT_RESET(RBX_CPLL_STAT_RESET),
      .PRESENT(GRP_PRESENT[RBX_GRP_CPLL])
  ) u_group_cpll (
      .clk(clk),
      .rst_n(apb_rst_n),
      .core_live(core_live),
      .apb_live(apb_live),
      .stat_live(chan_live[0]),
      .wr_en(grp_wr_en[RBX_GRP_CPLL]),
      .wr_index(addr_index),
      .wr_data(pwdata),
      .commit_set(grp_commit_set[RBX_GRP_CPLL]),
      .rd_index(req_index_q),
      .rd_cfg_data(grp_rd_cfg[WORD_W*RBX_GRP_CPLL+:WORD_W]),
      .rd_stat_data(grp_rd_stat[WORD_W*RBX_GRP_CPLL+:WORD_W]),
      .cfg_index_valid(grp_cfg_valid[RBX_GRP_CPLL]),
      .stat_index_valid(grp_stat_valid[RBX_GRP_CPLL]),
      .cfg_shadow(cpll_cfg_shadow),
      .cfg_committed(cpll_cfg_committed),
      .cfg_pending(grp_pending[RBX_GRP_CPLL]),
      .cfg_ack(cpll_cfg_ack),
      .stat_data(cpll_stat_data)
  );

  rbx_regs_group #(
      .NCFG(RBX_XNCO_NCFG),
      .NSTAT(RBX_XNCO_NSTAT),
      .CFG_RESET(RBX_XNCO_CFG_RESET),
      .STAT_RESET(RBX_XNCO_STAT_RESET),
      .PRESENT(GRP_PRESENT[RBX_GRP_XNCO])
  ) u_group_xnco (
      .clk(clk),
      .rst_n(apb_rst_n),
      .core_live(core_live),
      .apb_live(apb_live),
      .stat_live(core_live),
      .wr_en(grp_wr_en[RBX_GRP_XNCO]),
      .wr_index(addr_index),
      .wr_data(pwdata),
      .commit_set(grp_commit_set[RBX_GRP_XNCO]),
      .rd_index(req_index_q),
      .rd_cfg_data(grp_rd_cfg[WORD_W*RBX_GRP_XNCO+:WORD_W]),
      .rd_stat_data(grp_rd_stat[WORD_W*RBX_GRP_XNCO+:WORD_W]),
      .cfg_index_valid(grp_cfg_valid[RBX_GRP_XNCO]),
      .stat_index_valid(grp_stat_valid[RBX_GRP_XNCO]),
      .cfg_shadow(xnco_cfg_shadow),
      .cfg_committed(xnco_cfg_committed),
      .cfg_pending(grp_pending[RBX_GRP_XNCO]),
      .cfg_ack(xnco_cfg_ack),
      .stat_data(xnco_stat_data)
  );

  rbx_regs_group #(
      .NCFG(RBX_RACQ_NCFG),
      .NSTAT(RBX_RACQ_NSTAT),
      .CFG_RESET(RBX_RACQ_CFG_RESET),
      .STAT_RESET(RBX_RACQ_STAT_RESET),
      .PRESENT(GRP_PRESENT[RBX_GRP_RACQ])
  ) u_group_racq (
      .clk(clk),
      .rst_n(apb_rst_n),
      .core_live(core_live),
      .apb_live(apb_live),
      .stat_live(core_live),
      .wr_en(grp_wr_en[RBX_GRP_RACQ]),
      .wr_index(addr_index),
      .wr_data(pwdata),
      .commit_set(grp_commit_set[RBX_GRP_RACQ]),
      .rd_index(req_index_q),
      .rd_cfg_data(grp_rd_cfg[WORD_W*RBX_GRP_RACQ+:WORD_W]),
      .rd_stat_data(grp_rd_stat[WORD_W*RBX_GRP_RACQ+:WORD_W]),
      .cfg_index_valid(grp_cfg_valid[RBX_GRP_RACQ]),
      .stat_index_valid(grp_stat_valid[RBX_GRP_RACQ]),
      .cfg_shadow(racq_cfg_shadow),
      .cfg_committed(racq_cfg_committed),
      .cfg_pending(grp_pending[RBX_GRP_RACQ]),
      .cfg_ack(racq_cfg_ack),
      .stat_data(racq_stat_data)
  );

  rbx_regs_group #(
      .NCFG(RBX_RDLL_NCFG),
      .NSTAT(RBX_RDLL_NSTAT),
      .CFG_RESET(RBX_RDLL_CFG_RESET),
      .STAT_RESET(RBX_RDLL_STAT_RESET),
      .PRESENT(GRP_PRESENT[RBX_GRP_RDLL])
  ) u_group_rdll (
      .clk(clk),
      .rst_n(apb_rst_n),
      .core_live(core_live),
      .apb_live(apb_live),
      .stat_live(core_live),
      .wr_en(grp_wr_en[RBX_GRP_RDLL]),
      .wr_index(addr_index),
      .wr_data(pwdata),
      .commit_set(grp_commit_set[RBX_GRP_RDLL]),
      .rd_index(req_index_q),
      .rd_cfg_data(grp_rd_cfg[WORD_W*RBX_GRP_RDLL+:WORD_W]),
      .rd_stat_data(grp_rd_stat[WORD_W*RBX_GRP_RDLL+:WORD_W]),
      .cfg_index_valid(grp_cfg_valid[RBX_GRP_RDLL]),
      .stat_index_valid(grp_stat_valid[RBX_GRP_RDLL]),
      .cfg_shadow(rdll_cfg_shadow),
      .cfg_committed(rdll_cfg_committed),
      .cfg_pending(grp_pending[RBX_GRP_RDLL]),
      .cfg_ack(rdll_cfg_ack),
      .stat_data(rdll_stat_data)
  );

  rbx_regs_group #(
      .NCFG(RBX_RGEN_NCFG),
      .NSTAT(RBX_RGEN_NSTAT),
      .CFG_RESET(RBX_RGEN_CFG_RESET),
      .STAT_RESET(RGEN_STAT_RESET),
      .PRESENT(GRP_PRESENT[RBX_GRP_RGEN])
  ) u_group_rgen (
      .clk(clk),
      .rst_n(apb_rst_n),
      .core_live(core_live),
      .apb_live(apb_live),
      .stat_live(core_live),
      .wr_en(grp_wr_en[RBX_GRP_RGEN]),
      .wr_index(addr_index),
      .wr_data(pwdata),
      .commit_set(grp_commit_set[RBX_GRP_RGEN]),
      .rd_index(req_index_q),
      .rd_cfg_data(grp_rd_cfg[WORD_W*RBX_GRP_RGEN+:WORD_W]),
      .rd_stat_data(grp_rd_stat[WORD_W*RBX_GRP_RGEN+:WORD_W]),
      .cfg_index_valid(grp_cfg_valid[RBX_GRP_RGEN]),
      .stat_index_valid(grp_stat_valid[RBX_GRP_RGEN]),
      .cfg_shadow(rgen_cfg_shadow),
      .cfg_committed(rgen_cfg_committed),
      .cfg_pending(grp_pending[RBX_GRP_RGEN]),
      .cfg_ack(rgen_cfg_ack),
      .stat_data(rgen_stat_data)
  );

  rbx_regs_group #(
      .NCFG(RBX_TCD_NCFG),
      .NSTAT(RBX_TCD_NSTAT),
      .CFG_RESET(RBX_TCD_CFG_RESET),
      .STAT_RESET(RBX_TCD_STAT_RESET),
      .PRESENT(GRP_PRESENT[RBX_GRP_TCD])
  ) u_group_tcd (
      .clk(clk),
      .rst_n(apb_rst_n),
      .core_live(core_live),
      .apb_live(apb_live),
      .stat_live(chan_live[0]),
      .wr_en(grp_wr_en[RBX_GRP_TCD]),
      .wr_index(addr_index),
      .wr_data(pwdata),
      .commit_set(grp_commit_set[RBX_GRP_TCD]),
      .rd_index(req_index_q),
      .rd_cfg_data(grp_rd_cfg[WORD_W*RBX_GRP_TCD+:WORD_W]),
      .rd_stat_data(grp_rd_stat[WORD_W*RBX_GRP_TCD+:WORD_W]),
      .cfg_index_valid(grp_cfg_valid[RBX_GRP_TCD]),
      .stat_index_valid(grp_stat_valid[RBX_GRP_TCD]),
      .cfg_shadow(tcd_cfg_shadow),
      .cfg_committed(tcd_cfg_committed),
      .cfg_pending(grp_pending[RBX_GRP_TCD]),
      .cfg_ack(tcd_cfg_ack),
      .stat_data(tcd_stat_data)
  );

  rbx_regs_group #(
      .NCFG(RBX_DLMOD_NCFG),
      .NSTAT(RBX_DLMOD_NSTAT),
      .CFG_RESET(RBX_DLMOD_CFG_RESET),
      .STAT_RESET(RBX_DLMOD_STAT_RESET),
      .PRESENT(GRP_PRESENT[RBX_GRP_DLMOD])
  ) u_group_dlmod (
      .clk(clk),
      .rst_n(apb_rst_n),
      .core_live(core_live),
      .apb_live(apb_live),
      .stat_live(core_live),
      .wr_en(grp_wr_en[RBX_GRP_DLMOD]),
      .wr_index(addr_index),
      .wr_data(pwdata),
      .commit_set(grp_commit_set[RBX_GRP_DLMOD]),
      .rd_index(req_index_q),
      .rd_cfg_data(grp_rd_cfg[WORD_W*RBX_GRP_DLMOD+:WORD_W]),
      .rd_stat_data(grp_rd_stat[WORD_W*RBX_GRP_DLMOD+:WORD_W]),
      .cfg_index_valid(grp_cfg_valid[RBX_GRP_DLMOD]),
      .stat_index_valid(grp_stat_valid[RBX_GRP_DLMOD]),
      .cfg_shadow(dlmod_cfg_shadow),
      .cfg_committed(dlmod_cfg_committed),
      .cfg_pending(grp_pending[RBX_GRP_DLMOD]),
      .cfg_ack(dlmod_cfg_ack),
      .stat_data(dlmod_stat_data)
  );

  rbx_regs_group #(
      .NCFG(RBX_MEAS_NCFG),
      .NSTAT(RBX_MEAS_NSTAT),
      .CFG_RESET(RBX_MEAS_CFG_RESET),
      .STAT_RESET(MEAS_STAT_RESET),
      .PRESENT(GRP_PRESENT[RBX_GRP_MEAS])
  ) u_group_meas (
      .clk(clk),
      .rst_n(apb_rst_n),
      .core_live(core_live),
      .apb_live(apb_live),
      .stat_live(core_live),
      .wr_en(grp_wr_en[RBX_GRP_MEAS]),
      .wr_index(addr_index),
      .wr_data(pwdata),
      .commit_set(grp_commit_set[RBX_GRP_MEAS]),
      .rd_index(req_index_q),
      .rd_cfg_data(grp_rd_cfg[WORD_W*RBX_GRP_MEAS+:WORD_W]),
      .rd_stat_data(grp_rd_stat[WORD_W*RBX_GRP_MEAS+:WORD_W]),
      .cfg_index_valid(grp_cfg_valid[RBX_GRP_MEAS]),
      .stat_index_valid(grp_stat_valid[RBX_GRP_MEAS]),
      .cfg_shadow(meas_cfg_shadow),
      .cfg_committed(meas_cfg_committed),
      .cfg_pending(grp_pending[RBX_GRP_MEAS]),
      .cfg_ack(meas_cfg_ack),
      .stat_data(meas_stat_data)
  );

  // reference policy, present with two channels
  rbx_regs_group #(
      .NCFG(RBX_REF_NCFG),
      .NSTAT(RBX_REF_NSTAT),
      .CFG_RESET(RBX_REF_CFG_RESET),
      .STAT_RESET(RBX_REF_STAT_RESET),
      .PRESENT(GRP_PRESENT[RBX_GRP_REF])
  ) u_group_ref (
      .clk(clk),
      .rst_n(apb_rst_n),
      .core_live(core_live),
      .apb_live(apb_live),
      .stat_live(core_live),
      .wr_en(grp_wr_en[RBX_GRP_REF]),
      .wr_index(addr_index),
      .wr_data(pwdata),
      .commit_set(grp_commit_set[RBX_GRP_REF]),
      .rd_index(req_index_q),
      .rd_cfg_data(grp_rd_cfg[WORD_W*RBX_GRP_REF+:WORD_W]),
      .rd_stat_data(grp_rd_stat[WORD_W*RBX_GRP_REF+:WORD_W]),
      .cfg_index_valid(grp_cfg_valid[RBX_GRP_REF]),
      .stat_index_valid(grp_stat_valid[RBX_GRP_REF]),
      .cfg_shadow(ref_cfg_shadow),
      .cfg_committed(ref_cfg_committed),
      .cfg_pending(grp_pending[RBX_GRP_REF]),
      .cfg_ack(ref_cfg_ack),
      .stat_data(ref_stat_data)
  );

  // channel 1's receiver groups
  rbx_regs_group #(
      .NCFG(RBX_DDC_NCFG),
      .NSTAT(RBX_DDC_NSTAT),
      .CFG_RESET(RBX_DDC_CFG_RESET),
      .STAT_RESET(RBX_DDC_STAT_RESET),
      .PRESENT(CH1_PRESENT[RBX_GRP_DDC])
  ) u_group_ddc1 (
      .clk(clk),
      .rst_n(apb_rst_n),
      .core_live(core_live),
      .apb_live(apb_live),
      .stat_live(chan_live[1]),
      .wr_en(grp_wr_en[GRP_N + RBX_GRP_DDC]),
      .wr_index(addr_index),
      .wr_data(pwdata),
      .commit_set(grp_commit_set[GRP_N + RBX_GRP_DDC]),
      .rd_index(req_index_q),
      .rd_cfg_data(grp_rd_cfg[WORD_W*(GRP_N + RBX_GRP_DDC)+:WORD_W]),
      .rd_stat_data(grp_rd_stat[WORD_W*(GRP_N + RBX_GRP_DDC)+:WORD_W]),
      .cfg_index_valid(grp_cfg_valid[GRP_N + RBX_GRP_DDC]),
      .stat_index_valid(grp_stat_valid[GRP_N + RBX_GRP_DDC]),
      .cfg_shadow(ddc1_cfg_shadow),
      .cfg_committed(ddc1_cfg_committed),
      .cfg_pending(grp_pending[GRP_N + RBX_GRP_DDC]),
      .cfg_ack(ddc1_cfg_ack),
      .stat_data(ddc1_stat_data)
  );

  rbx_regs_group #(
      .NCFG(RBX_AGC_NCFG),
      .NSTAT(RBX_AGC_NSTAT),
      .CFG_RESET(RBX_AGC_CFG_RESET),
      .STAT_RESET(RBX_AGC_STAT_RESET),
      .PRESENT(CH1_PRESENT[RBX_GRP_AGC])
  ) u_group_agc1 (
      .clk(clk),
      .rst_n(apb_rst_n),
      .core_live(core_live),
      .apb_live(apb_live),
      .stat_live(chan_live[1]),
      .wr_en(grp_wr_en[GRP_N + RBX_GRP_AGC]),
      .wr_index(addr_index),
      .wr_data(pwdata),
      .commit_set(grp_commit_set[GRP_N + RBX_GRP_AGC]),
      .rd_index(req_index_q),
      .rd_cfg_data(grp_rd_cfg[WORD_W*(GRP_N + RBX_GRP_AGC)+:WORD_W]),
      .rd_stat_data(grp_rd_stat[WORD_W*(GRP_N + RBX_GRP_AGC)+:WORD_W]),
      .cfg_index_valid(grp_cfg_valid[GRP_N + RBX_GRP_AGC]),
      .stat_index_valid(grp_stat_valid[GRP_N + RBX_GRP_AGC]),
      .cfg_shadow(agc1_cfg_shadow),
      .cfg_committed(agc1_cfg_committed),
      .cfg_pending(grp_pending[GRP_N + RBX_GRP_AGC]),
      .cfg_ack(agc1_cfg_ack),
      .stat_data(agc1_stat_data)
  );

  rbx_regs_group #(
      .NCFG(RBX_ACQ_NCFG),
      .NSTAT(RBX_ACQ_NSTAT),
      .CFG_RESET(RBX_ACQ_CFG_RESET),
      .STAT_RESET(RBX_ACQ_STAT_RESET),
      .PRESENT(CH1_PRESENT[RBX_GRP_ACQ])
  ) u_group_acq1 (
      .clk(clk),
      .rst_n(apb_rst_n),
      .core_live(core_live),
      .apb_live(apb_live),
      .stat_live(chan_live[1]),
      .wr_en(grp_wr_en[GRP_N + RBX_GRP_ACQ]),
      .wr_index(addr_index),
      .wr_data(pwdata),
      .commit_set(grp_commit_set[GRP_N + RBX_GRP_ACQ]),
      .rd_index(req_index_q),
      .rd_cfg_data(grp_rd_cfg[WORD_W*(GRP_N + RBX_GRP_ACQ)+:WORD_W]),
      .rd_stat_data(grp_rd_stat[WORD_W*(GRP_N + RBX_GRP_ACQ)+:WORD_W]),
      .cfg_index_valid(grp_cfg_valid[GRP_N + RBX_GRP_ACQ]),
      .stat_index_valid(grp_stat_valid[GRP_N + RBX_GRP_ACQ]),
      .cfg_shadow(acq1_cfg_shadow),
      .cfg_committed(acq1_cfg_committed),
      .cfg_pending(grp_pending[GRP_N + RBX_GRP_ACQ]),
      .cfg_ack(acq1_cfg_ack),
      .stat_data(acq1_stat_data)
  );

  rbx_regs_group #(
      .NCFG(RBX_CPLL_NCFG),
      .NSTAT(RBX_CPLL_NSTAT),
      .CFG_RESET(RBX_CPLL_CFG_RESET),
      .STAT_RESET(RBX_CPLL_STAT_RESET),
      .PRESENT(CH1_PRESENT[RBX_GRP_CPLL])
  ) u_group_cpll1 (
      .clk(clk),
      .rst_n(apb_rst_n),
      .core_live(core_live),
      .apb_live(apb_live),
      .stat_live(chan_live[1]),
      .wr_en(grp_wr_en[GRP_N + RBX_GRP_CPLL]),
      .wr_index(addr_index),
      .wr_data(pwdata),
      .commit_set(grp_commit_set[GRP_N + RBX_GRP_CPLL]),
      .rd_index(req_index_q),
      .rd_cfg_data(grp_rd_cfg[WORD_W*(GRP_N + RBX_GRP_CPLL)+:WORD_W]),
      .rd_stat_data(grp_rd_stat[WORD_W*(GRP_N + RBX_GRP_CPLL)+:WORD_W]),
      .cfg_index_valid(grp_cfg_valid[GRP_N + RBX_GRP_CPLL]),
      .stat_index_valid(grp_stat_valid[GRP_N + RBX_GRP_CPLL]),
      .cfg_shadow(cpll1_cfg_shadow),
      .cfg_committed(cpll1_cfg_committed),
      .cfg_pending(grp_pending[GRP_N + RBX_GRP_CPLL]),
      .cfg_ack(cpll1_cfg_ack),
      .stat_data(cpll1_stat_data)
  );

  rbx_regs_group #(
      .NCFG(RBX_TCD_NCFG),
      .NSTAT(RBX_TCD_NSTAT),
      .CFG_RESET(RBX_TCD_CFG_RESET),
      .STAT_RESET(RBX_TCD_STAT_RESET),
      .PRESENT(CH1_PRESENT[RBX_GRP_TCD])
  ) u_group_tcd1 (
      .clk(clk),
      .rst_n(apb_rst_n),
      .core_live(core_live),
      .apb_live(apb_live),
      .stat_live(chan_live[1]),
      .wr_en(grp_wr_en[GRP_N + RBX_GRP_TCD]),
      .wr_index(addr_index),
      .wr_data(pwdata),
      .commit_set(grp_commit_set[GRP_N + RBX_GRP_TCD]),
      .rd_index(req_index_q),
      .rd_cfg_data(grp_rd_cfg[WORD_W*(GRP_N + RBX_GRP_TCD)+:WORD_W]),
      .rd_stat_data(grp_rd_stat[WORD_W*(GRP_N + RBX_GRP_TCD)+:WORD_W]),
      .cfg_index_valid(grp_cfg_valid[GRP_N + RBX_GRP_TCD]),
      .stat_index_valid(grp_stat_valid[GRP_N + RBX_GRP_TCD]),
      .cfg_shadow(tcd1_cfg_shadow),
      .cfg_committed(tcd1_cfg_committed),
      .cfg_pending(grp_pending[GRP_N + RBX_GRP_TCD]),
      .cfg_ack(tcd1_cfg_ack),
      .stat_data(tcd1_stat_data)
  );

  assign ddc_cfg_pending   = grp_pending[RBX_GRP_DDC];
  assign agc_cfg_pending   = grp_pending[RBX_GRP_AGC];
  assign acq_cfg_pending   = grp_pending[RBX_GRP_ACQ];
  assign cpll_cfg_pending  = grp_pending[RBX_GRP_CPLL];
  assign xnco_cfg_pending  = grp_pending[RBX_GRP_XNCO];
  assign dlmod_cfg_pending = grp_pending[RBX_GRP_DLMOD];
  assign rgen_cfg_pending  = grp_pending[RBX_GRP_RGEN];
  assign rdll_cfg_pending  = grp_pending[RBX_GRP_RDLL];
  assign racq_cfg_pending  = grp_pending[RBX_GRP_RACQ];
  assign meas_cfg_pending  = grp_pending[RBX_GRP_MEAS];
  assign tcd_cfg_pending   = grp_pending[RBX_GRP_TCD];
  assign ref_cfg_pending   = grp_pending[RBX_GRP_REF];
  assign ddc1_cfg_pending  = grp_pending[GRP_N+RBX_GRP_DDC];
  assign agc1_cfg_pending  = grp_pending[GRP_N+RBX_GRP_AGC];
  assign acq1_cfg_pending  = grp_pending[GRP_N+RBX_GRP_ACQ];
  assign cpll1_cfg_pending = grp_pending[GRP_N+RBX_GRP_CPLL];
  assign tcd1_cfg_pending  = grp_pending[GRP_N+RBX_GRP_TCD];

  // Slots without a group hold their place as absent.
  genvar g;
  generate
    for (g = 0; g < SLOT_N; g = g + 1) begin : g_slot
      if (!SLOT_BUILT[g]) begin : g_unbuilt
        assign grp_pending[g] = 1'b0;
        assign grp_cfg_valid[g] = 1'b0;
        assign grp_stat_valid[g] = 1'b0;
        assign grp_rd_cfg[WORD_W*g+:WORD_W] = {WORD_W{1'b0}};
        assign grp_rd_stat[WORD_W*g+:WORD_W] = {WORD_W{1'b0}};
      end
    end
  endgenerate

  // request of the unit blocks
  reg unit_present;
  reg unit_cfg_valid;
  reg unit_stat_valid;
  reg [SLOT_N-1:0] unit_sel;
  integer i;

  always @(*) begin
    for (i = 0; i < GRP_N; i = i + 1) begin
      unit_sel[i] = block_unit && !page1 && unit_group == i[3:0];
      unit_sel[GRP_N+i] = block_unit && page1 && unit_group == i[3:0];
    end
    unit_present = |(unit_sel & SLOT_PRESENT);
    unit_cfg_valid = |(unit_sel & grp_cfg_valid);
    unit_stat_valid = |(unit_sel & grp_stat_valid);
  end

  // M and N of zero are refused at the write
  wire xnco_block = addr_block == RBX_BLK_XNCO;
  wire xnco_mn_word = ({1'b0, addr_index} == RBX_XNCO_W_M[5:0]) ||
      ({1'b0, addr_index} == RBX_XNCO_W_N[5:0]);
  wire xnco_mn_zero = xnco_block && !addr_stat && xnco_mn_word &&
      (pwdata[XNCO_MN_MSB:RBX_XNCO_MN_LSB] == {RBX_MN_W{1'b0}});

  // HANDOVER.SETTLE below 16 (either channel) and RCLK 6 or 7 are refused at the write
  wire cpll_settle_word = (addr_block == RBX_BLK_CPLL) && !addr_stat &&
      ({1'b0, addr_index} == RBX_CPLL_W_HANDOVER[5:0]);
  wire cpll_settle_short = cpll_settle_word &&
      (pwdata[SETTLE_MSB:RBX_CPLL_SETTLE_LSB] < RBX_CPLL_SETTLE_MIN[RBX_CPLL_SETTLE_W-1:0]);
  wire rdll_ctrl_word = (addr_block == RBX_BLK_RDLL) && !addr_stat &&
      ({1'b0, addr_index} == RBX_RDLL_W_CTRL[5:0]);
  wire rdll_rclk_bad = rdll_ctrl_word &&
      (pwdata[RCLK_MSB:RBX_RDLL_CTRL_RCLK_LSB] > RBX_RDLL_RCLK_MAX[RBX_RDLL_SEL_W-1:0]);

  // POLICY.MODE 3 is refused at the write
  wire ref_policy_word = (addr_block == RBX_BLK_REF) && !addr_stat &&
      ({1'b0, addr_index} == RBX_REF_W_POLICY[5:0]);
  wire ref_mode_bad = ref_policy_word && (&pwdata[MODE_MSB:RBX_REF_POLICY_MODE_LSB]);

  // m_a <= m_b 2^e, exact for every e
  function k1_at_most;
    input [15:0] m_a;
    input [15:0] m_b;
    input signed [8:0] e;
    reg [4:0] left;
    reg [46:0] a_up;
    reg [46:0] b_up;
    begin
      // five bits of e + 15 cover e from -15 to 15, the only values that reach the compare
      left = e[4:0] + 5'd15;
      a_up = {16'd0, m_a, 15'd0};
      b_up = {31'd0, m_b} << left;
      if (m_b == 16'd0 || e < -9'sd15) k1_at_most = (m_a == 16'd0);
      else if (e > 9'sd15) k1_at_most = 1'b1;
      else k1_at_most = (a_up <= b_up);
    end
  endfunction

  // The K1 pair is checked when COMMIT asks for the carrier group, so the two words can be
  // written in any order. The shadow cannot change between the setup and the access phase.
  // One check serves both channels, on the shadow of the page that the COMMIT is written to.
  wire k1_page1 = DUAL && page1;
  wire [RBX_CPLL_K_MANT_W-1:0] wide_mant = k1_page1 ?
      cpll1_cfg_shadow[32*RBX_CPLL_W_WIDE_K1+RBX_CPLL_K_MANT_LSB+:RBX_CPLL_K_MANT_W] :
      cpll_cfg_shadow[32*RBX_CPLL_W_WIDE_K1+RBX_CPLL_K_MANT_LSB+:RBX_CPLL_K_MANT_W];
  wire [RBX_CPLL_K_SHIFT_W-1:0] wide_shift = k1_page1 ?
      cpll1_cfg_shadow[32*RBX_CPLL_W_WIDE_K1+RBX_CPLL_K_SHIFT_LSB+:RBX_CPLL_K_SHIFT_W] :
      cpll_cfg_shadow[32*RBX_CPLL_W_WIDE_K1+RBX_CPLL_K_SHIFT_LSB+:RBX_CPLL_K_SHIFT_W];
  wire [RBX_CPLL_K_MANT_W-1:0] track_mant = k1_page1 ?
      cpll1_cfg_shadow[32*RBX_CPLL_W_TRACK_K1+RBX_CPLL_K_MANT_LSB+:RBX_CPLL_K_MANT_W] :
      cpll_cfg_shadow[32*RBX_CPLL_W_TRACK_K1+RBX_CPLL_K_MANT_LSB+:RBX_CPLL_K_MANT_W];
  wire [RBX_CPLL_K_SHIFT_W-1:0] track_shift = k1_page1 ?
      cpll1_cfg_shadow[32*RBX_CPLL_W_TRACK_K1+RBX_CPLL_K_SHIFT_LSB+:RBX_CPLL_K_SHIFT_W] :
      cpll_cfg_shadow[32*RBX_CPLL_W_TRACK_K1+RBX_CPLL_K_SHIFT_LSB+:RBX_CPLL_K_SHIFT_W];
  wire signed [8:0] wide_up_exp = $signed({3'd0, wide_shift}) - $signed({3'd0, track_shift}) +
      $signed(RBX_CPLL_K1_WIDE_OVER_TRACK_LOG2[8:0]);
  wire signed [8:0] track_up_exp = $signed({3'd0, track_shift}) - $signed({3'd0, wide_shift}) +
      $signed(RBX_CPLL_K1_TRACK_OVER_WIDE_LOG2[8:0]);
  wire cpll_k1_in_range = k1_at_most(wide_mant, track_mant, wide_up_exp) &&
      k1_at_most(track_mant, wide_mant, track_up_exp);

  // errors known from the request, pending and core reset are added in the access phase
  wire unit_cfg_error = !unit_cfg_valid ||
      (pwrite && (xnco_mn_zero || cpll_settle_short || rdll_rclk_bad || ref_mode_bad));
  wire unit_stat_error = !unit_stat_valid || pwrite;
  wire unit_error = !unit_present || (addr_stat ? unit_stat_error : unit_cfg_error);

  reg sys_known;
  reg sys_read_only;
  always @(*) begin
    sys_known = 1'b1;
    sys_read_only = 1'b0;
    case (addr_word)
      SYS_W_ID: sys_read_only = 1'b1;
      SYS_W_COMMIT: sys_read_only = 1'b0;
      SYS_W_FLAGS: sys_read_only = 1'b0;
      SYS_W_IRQ_EN: sys_read_only = 1'b0;
      SYS_W_IRQ_STATUS: sys_read_only = 1'b1;
      SYS_W_SCRATCH: sys_read_only = 1'b0;
      SYS_W_STATUS: sys_read_only = 1'b1;
      SYS_W_CHAN_RESET: sys_read_only = 1'b0;
      default: sys_known = 1'b0;
    endcase
  end

  // channel 1's block 0 has COMMIT, FLAGS, IRQ_EN and IRQ_STATUS only
  wire sys_page1_word = (addr_word == SYS_W_COMMIT) || (addr_word == SYS_W_FLAGS) ||
      (addr_word == SYS_W_IRQ_EN) || (addr_word == SYS_W_IRQ_STATUS);
  wire sys_page_ok = !page1 || (DUAL && sys_page1_word);

  wire commit_k1_bad = pwrite && (addr_word == SYS_W_COMMIT) && pwdata[RBX_GRP_CPLL] &&
      !cpll_k1_in_range;
  wire sys_error = !sys_known || !sys_page_ok || (pwrite && sys_read_only) || commit_k1_bad;
  wire req_error = addr_misaligned || strobe_bad ||
      (block_sys ? sys_error : (block_unit ? unit_error : 1'b1));
  wire sys_write_req = pwrite && block_sys;

  // Request registers. They load in every clock and have no reset, because APB holds the request
  // from the setup phase to the end of the access phase, and a transfer that waits in its access
  // phase through presetn must find its own decode in the first clock after the reset.
  reg [SLOT_N-1:0] req_unit_q;
  reg [SLOT_N-1:0] req_cfg_write_q;
  reg [5:0] req_word_q;
  reg req_page1_q;
  reg req_sys_q;
  reg req_stat_q;
  reg req_error_q;
  reg req_commit_q;
  reg req_flags_q;
  reg req_irq_en_q;
  reg req_scratch_q;
  reg req_chan_reset_q;
  reg req_read_q;
  reg req_meas_stat_q;

  always @(posedge clk) begin
    req_unit_q       <= unit_sel;
    req_cfg_write_q  <= {SLOT_N{pwrite && !addr_stat}} & unit_sel;
    req_word_q       <= addr_word;
    req_index_q      <= addr_index;
    req_page1_q      <= DUAL && page1;
    req_sys_q        <= block_sys;
    req_stat_q       <= addr_stat;
    req_error_q      <= req_error;
    req_commit_q     <= sys_write_req && (addr_word == SYS_W_COMMIT);
    req_flags_q      <= sys_write_req && (addr_word == SYS_W_FLAGS);
    req_irq_en_q     <= sys_write_req && (addr_word == SYS_W_IRQ_EN);
    req_scratch_q    <= sys_write_req && (addr_word == SYS_W_SCRATCH);
    req_chan_reset_q <= sys_write_req && (addr_word == SYS_W_CHAN_RESET);
    req_read_q       <= !pwrite;
    req_meas_stat_q  <= !pwrite && (addr_block == RBX_BLK_MEAS) && addr_stat;
  end

  // access phase
  wire access = psel & penable;
  wire pending_error = |(req_cfg_write_q & grp_pending);
  wire commit_in_reset = req_commit_q & ~core_live;
  wire access_error = req_error_q | pending_error | commit_in_reset;
  wire access_ok = access & ~access_error;
  wire rd_ok = access_ok & req_read_q;

  // write strobes, with the page picking the channel
  wire commit_write = access_ok & req_commit_q;
  wire flags_write = access_ok & req_flags_q & ~req_page1_q;
  wire irq_en_write = access_ok & req_irq_en_q & ~req_page1_q;
  wire flags1_write = access_ok & req_flags_q & req_page1_q;
  wire irq_en1_write = access_ok & req_irq_en_q & req_page1_q;
  wire scratch_write = access_ok & req_scratch_q;
  wire chan_reset_write = access_ok & req_chan_reset_q;

  generate
    for (g = 0; g < GRP_N; g = g + 1) begin : g_strobe
      assign grp_wr_en[g] = access_ok & req_cfg_write_q[g];
      assign grp_wr_en[GRP_N+g] = access_ok & req_cfg_write_q[GRP_N+g];
      assign grp_commit_set[g] = commit_write & ~req_page1_q & pwdata[g] & SLOT_PRESENT[g];
      assign grp_commit_set[GRP_N+g] = commit_write & req_page1_q & pwdata[g] &
          SLOT_PRESENT[GRP_N+g];
    end
  endgenerate

  // flags, interrupt enables, scratch and channel reset
  reg [RBX_FLAG_N-1:0] flags_q;
  reg [RBX_FLAG_N-1:0] irq_en_q;
  reg [RBX_FLAG_N-1:0] flags1_q;
  reg [RBX_FLAG_N-1:0] irq_en1_q;
  reg [WORD_W-1:0] scratch_q;
  reg [1:0] chan_reset_q;
  reg irq_q;

  wire [RBX_FLAG_N-1:0] flags_clear = flags_write ? pwdata[RBX_FLAG_N-1:0] : {RBX_FLAG_N{1'b0}};
  wire [RBX_FLAG_N-1:0] flags_next = ((flags_q & ~flags_clear) | evt) & FLAG0_MASK;
  wire [RBX_FLAG_N-1:0] irq_en_next = (irq_en_write ? pwdata[RBX_FLAG_N-1:0] : irq_en_q) &
      FLAG0_MASK;

  wire [RBX_FLAG_N-1:0] flags1_clear = flags1_write ? pwdata[RBX_FLAG_N-1:0] :
      {RBX_FLAG_N{1'b0}};
  wire [RBX_FLAG_N-1:0] flags1_next = ((flags1_q & ~flags1_clear) | evt1) & FLAG1_MASK;
  wire [RBX_FLAG_N-1:0] irq_en1_next = (irq_en1_write ? pwdata[RBX_FLAG_N-1:0] : irq_en1_q) &
      FLAG1_MASK;

  always @(posedge clk or negedge apb_rst_n) begin
    if (!apb_rst_n) begin
      flags_q <= {RBX_FLAG_N{1'b0}};
      irq_en_q <= {RBX_FLAG_N{1'b0}};
      flags1_q <= {RBX_FLAG_N{1'b0}};
      irq_en1_q <= {RBX_FLAG_N{1'b0}};
      irq_q <= 1'b0;
    end else begin
      flags_q <= flags_next;
      irq_en_q <= irq_en_next;
      flags1_q <= flags1_next;
      irq_en1_q <= irq_en1_next;
      irq_q <= |{flags_next & irq_en_next, flags1_next & irq_en1_next};
    end
  end

  always @(posedge clk or negedge apb_rst_n) begin
    if (!apb_rst_n) begin
      scratch_q <= {WORD_W{1'b0}};
    end else if (scratch_write) begin
      scratch_q <= pwdata;
    end
  end

  always @(posedge clk or negedge apb_rst_n) begin
    if (!apb_rst_n) begin
      chan_reset_q <= 2'b00;
    end else if (chan_reset_write) begin
      chan_reset_q <= pwdata[1:0] & CHAN_MASK;
    end
  end

  // read data, as AND-OR trees of the registered one-hot selects
  reg [WORD_W-1:0] unit_rd_data;
  integer j;

  always @(*) begin
    unit_rd_data = {WORD_W{1'b0}};
    for (j = 0; j < SLOT_N; j = j + 1) begin
      unit_rd_data = unit_rd_data |
          ({WORD_W{req_unit_q[j] & SLOT_PRESENT[j] & req_stat_q}} &
          grp_rd_stat[WORD_W*j+:WORD_W]) |
          ({WORD_W{req_unit_q[j] & SLOT_PRESENT[j] & ~req_stat_q}} &
          grp_rd_cfg[WORD_W*j+:WORD_W]);
    end
  end

  reg [WORD_W-1:0] sys_rd_data;
  always @(*) begin
    sys_rd_data = {WORD_W{1'b0}};
    if (req_page1_q) begin
      case (req_word_q)
        SYS_W_COMMIT: sys_rd_data[GRP_N-1:0] = grp_pending[SLOT_N-1:GRP_N];
        SYS_W_FLAGS: sys_rd_data[RBX_FLAG_N-1:0] = flags1_q;
        SYS_W_IRQ_EN: sys_rd_data[RBX_FLAG_N-1:0] = irq_en1_q;
        SYS_W_IRQ_STATUS: sys_rd_data[RBX_FLAG_N-1:0] = flags1_q & irq_en1_q;
        default: sys_rd_data = {WORD_W{1'b0}};
      endcase
    end else begin
      case (req_word_q)
        SYS_W_ID: sys_rd_data = ID_WORD;
        SYS_W_COMMIT: sys_rd_data[GRP_N-1:0] = grp_pending[GRP_N-1:0];
        SYS_W_FLAGS: sys_rd_data[RBX_FLAG_N-1:0] = flags_q;
        SYS_W_IRQ_EN: sys_rd_data[RBX_FLAG_N-1:0] = irq_en_q;
        SYS_W_IRQ_STATUS: sys_rd_data[RBX_FLAG_N-1:0] = flags_q & irq_en_q;
        SYS_W_SCRATCH: sys_rd_data = scratch_q;
        SYS_W_STATUS: sys_rd_data[RBX_STATUS_CORE_RESET] = ~core_live;
        SYS_W_CHAN_RESET: sys_rd_data[1:0] = chan_reset_q;
        default: sys_rd_data = {WORD_W{1'b0}};
      endcase
    end
  end

  wire [WORD_W-1:0] rd_data = req_sys_q ? sys_rd_data : unit_rd_data;

  assign prdata = (rd_ok & apb_rst_n) ? rd_data : {WORD_W{1'b0}};
  assign pready = apb_rst_n;
  assign pslverr = access & access_error & apb_rst_n;
  assign irq = irq_q;
  assign chan_reset = chan_reset_q & {2{apb_live}};

  // accepted status read of the MEAS block, in its access-phase clock
  assign meas_stat_rd = rd_ok & apb_rst_n & req_meas_stat_q;
  assign meas_stat_rd_index = req_index_q;

endmodule
