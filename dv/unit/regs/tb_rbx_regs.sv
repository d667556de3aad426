// Unit testbench of the register file and reset control.
`timescale 1ns / 1ps
module tb_rbx_regs #(
    parameter int BUILD = 0,
    parameter int CHANNELS = 1
);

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
  `include "rbx_dlmod_regs.vh"
  `include "rbx_meas_regs.vh"
  `include "rbx_tcd_regs.vh"
  `include "rbx_ref_regs.vh"

  // slots 0 to GRPS-1 are channel 0's groups, GRPS up channel 1's at the same COMMIT bits
  localparam int GRPS = RBX_GRP_N;
  localparam int SLOTS = 2 * GRPS;
  localparam int WORDS = 32;
  localparam real HALF_PERIOD = 7.8125;
  localparam bit DUAL = (CHANNELS == 2);
  localparam logic [31:0] ID_EXPECT = {16'h5242, 8'h11, 2'd0, 2'(CHANNELS), 2'd0, 2'(BUILD)};
  localparam logic [31:0] FLAG0_MASK = DUAL ? (32'd1 << RBX_FLAG_N) - 1 :
      ((32'd1 << RBX_FLAG_N) - 1) & ~(32'd1 << RBX_FLAG_REF_CHANGE);
  localparam logic [31:0] FLAG1_MASK = DUAL ? 32'(RBX_FLAG_RX_MASK) : 32'd0;
  localparam logic [31:0] CHAN_MASK = DUAL ? 32'd3 : 32'd1;

  // clock and pins
  logic clk = 1'b0;
  bit   clk_run = 1'b1;
  logic rst_n_pin = 1'b1;
  logic presetn_pin = 1'b1;

  always begin
    #(HALF_PERIOD);
    if (clk_run) clk = ~clk;
  end

  logic core_rst_n;
  logic apb_rst_n;
  logic core_live;
  logic apb_live;
  logic [1:0] chan_live;
  logic cfg_reload;
  logic [1:0] chan_reset;

  // A read cannot have its access phase in the clock after a CHAN_RESET write, which is the last
  // clock before the hold, so tests can also hold a channel here.
  logic [1:0] hold_force = 2'b00;
  wire [1:0] chan_hold = chan_reset | hold_force;

  rbx_rst_ctrl u_rst (
      .clk(clk),
      .rst_n(rst_n_pin),
      .presetn(presetn_pin),
      .chan_hold(chan_hold),
      .core_rst_n(core_rst_n),
      .apb_rst_n(apb_rst_n),
      .core_live(core_live),
      .apb_live(apb_live),
      .chan_live(chan_live),
      .cfg_reload(cfg_reload)
  );

  // each channel's reset flop, as the receiver channels have it
  logic [1:0] chan_rst_n;

  for (genvar c = 0; c < 2; c++) begin : g_chan_rst
    rbx_chan_rst u_chan_rst (
        .clk(clk),
        .rst_n(core_rst_n),
        .hold(chan_hold[c]),
        .chan_rst_n(chan_rst_n[c]),
        .chan_held(),
        .chan_reload()
    );
  end

  // APB
  logic [12:0] paddr = '0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  // events
  logic [RBX_FLAG_N-1:0] evt_random = '0;
  logic [RBX_FLAG_N-1:0] evt_force = '0;
  wire [RBX_FLAG_N-1:0] evt = evt_random | evt_force;
  logic [RBX_FLAG_N-1:0] evt1_random = '0;
  logic [RBX_FLAG_N-1:0] evt1_force = '0;
  wire [RBX_FLAG_N-1:0] evt1 = evt1_random | evt1_force;
  int evt_rate = 0;
  int evt1_rate = 0;

  // unit boundaries
  logic [SLOTS-1:0] bnd_random = '0;
  logic [SLOTS-1:0] bnd_force = '0;
  wire [SLOTS-1:0] bnd = bnd_random | bnd_force;
  int bnd_period = 0;

  // group ports
  logic [32*RBX_DDC_NCFG-1:0] ddc_shadow, ddc_committed;
  logic [32*RBX_AGC_NCFG-1:0] agc_shadow, agc_committed;
  logic [32*RBX_RGEN_NCFG-1:0] rgen_shadow, rgen_committed;
  logic [32*RBX_RDLL_NCFG-1:0] rdll_shadow, rdll_committed;
  logic [32*RBX_RACQ_NCFG-1:0] racq_shadow, racq_committed;
  logic [32*RBX_ACQ_NCFG-1:0] acq_shadow, acq_committed;
  logic [32*RBX_CPLL_NCFG-1:0] cpll_shadow, cpll_committed;
  logic [32*RBX_XNCO_NCFG-1:0] xnco_shadow, xnco_committed;
  logic [32*RBX_DLMOD_NCFG-1:0] dlmod_shadow, dlmod_committed;
  logic [32*RBX_MEAS_NCFG-1:0] meas_shadow, meas_committed;
  logic [32*RBX_TCD_NCFG-1:0] tcd_shadow, tcd_committed;
  logic [32*RBX_DDC_NSTAT-1:0] ddc_stat;
  logic [32*RBX_AGC_NSTAT-1:0] agc_stat;
  logic [32*RBX_RGEN_NSTAT-1:0] rgen_stat;
  logic [32*RBX_RDLL_NSTAT-1:0] rdll_stat;
  logic [32*RBX_RACQ_NSTAT-1:0] racq_stat;
  logic [32*RBX_ACQ_NSTAT-1:0] acq_stat;
  logic [32*RBX_CPLL_NSTAT-1:0] cpll_stat;
  logic [32*RBX_XNCO_NSTAT-1:0] xnco_stat;
  logic [32*RBX_DLMOD_NSTAT-1:0] dlmod_stat;
  logic [32*RBX_MEAS_NSTAT-1:0] meas_stat;
  logic [32*RBX_TCD_NSTAT-1:0] tcd_stat;
  logic meas_stat_rd;
  logic [4:0] meas_stat_rd_index;
  logic [32*RBX_DDC_NCFG-1:0] ddc1_shadow, ddc1_committed;
  logic [32*RBX_AGC_NCFG-1:0] agc1_shadow, agc1_committed;
  logic [32*RBX_ACQ_NCFG-1:0] acq1_shadow, acq1_committed;
  logic [32*RBX_CPLL_NCFG-1:0] cpll1_shadow, cpll1_committed;
  logic [32*RBX_TCD_NCFG-1:0] tcd1_shadow, tcd1_committed;
  logic [32*RBX_REF_NCFG-1:0] ref_shadow, ref_committed;
  logic [32*RBX_DDC_NSTAT-1:0] ddc1_stat;
  logic [32*RBX_AGC_NSTAT-1:0] agc1_stat;
  logic [32*RBX_ACQ_NSTAT-1:0] acq1_stat;
  logic [32*RBX_CPLL_NSTAT-1:0] cpll1_stat;
  logic [32*RBX_TCD_NSTAT-1:0] tcd1_stat;
  logic [32*RBX_REF_NSTAT-1:0] ref_stat;
  logic [SLOTS-1:0] pending;
  logic [SLOTS-1:0] ack;

  rbx_regs #(
      .BUILD(BUILD),
      .CHANNELS(CHANNELS)
  ) u_dut (
      .clk(clk),
      .apb_rst_n(apb_rst_n),
      .apb_live(apb_live),
      .core_live(core_live),
      .chan_live(chan_live),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .evt(evt),
      .irq(irq),
      .ddc_cfg_shadow(ddc_shadow),
      .ddc_cfg_committed(ddc_committed),
      .ddc_cfg_pending(pending[RBX_GRP_DDC]),
      .ddc_cfg_ack(ack[RBX_GRP_DDC]),
      .ddc_stat_data(ddc_stat),
      .agc_cfg_shadow(agc_shadow),
      .agc_cfg_committed(agc_committed),
      .agc_cfg_pending(pending[RBX_GRP_AGC]),
      .agc_cfg_ack(ack[RBX_GRP_AGC]),
      .agc_stat_data(agc_stat),
      .rgen_cfg_shadow(rgen_shadow),
      .rgen_cfg_committed(rgen_committed),
      .rgen_cfg_pending(pending[RBX_GRP_RGEN]),
      .rgen_cfg_ack(ack[RBX_GRP_RGEN]),
      .rgen_stat_data(rgen_stat),
      .rdll_cfg_shadow(rdll_shadow),
      .rdll_cfg_committed(rdll_committed),
      .rdll_cfg_pending(pending[RBX_GRP_RDLL]),
      .rdll_cfg_ack(ack[RBX_GRP_RDLL]),
      .rdll_stat_data(rdll_stat),
      .racq_cfg_shadow(racq_shadow),
      .racq_cfg_committed(racq_committed),
      .racq_cfg_pending(pending[RBX_GRP_RACQ]),
      .racq_cfg_ack(ack[RBX_GRP_RACQ]),
      .racq_stat_data(racq_stat),
      .acq_cfg_shadow(acq_shadow),
      .acq_cfg_committed(acq_committed),
      .acq_cfg_pending(pending[RBX_GRP_ACQ]),
      .acq_cfg_ack(ack[RBX_GRP_ACQ]),
      .acq_stat_data(acq_stat),
      .cpll_cfg_shadow(cpll_shadow),
      .cpll_cfg_committed(cpll_committed),
      .cpll_cfg_pending(pending[RBX_GRP_CPLL]),
      .cpll_cfg_ack(ack[RBX_GRP_CPLL]),
      .cpll_stat_data(cpll_stat),
      .xnco_cfg_shadow(xnco_shadow),
      .xnco_cfg_committed(xnco_committed),
      .xnco_cfg_pending(pending[RBX_GRP_XNCO]),
      .xnco_cfg_ack(ack[RBX_GRP_XNCO]),
      .xnco_stat_data(xnco_stat),
      .dlmod_cfg_shadow(dlmod_shadow),
      .dlmod_cfg_committed(dlmod_committed),
      .dlmod_cfg_pending(pending[RBX_GRP_DLMOD]),
      .dlmod_cfg_ack(ack[RBX_GRP_DLMOD]),
      .dlmod_stat_data(dlmod_stat),
      .tcd_cfg_shadow(tcd_shadow),
      .tcd_cfg_committed(tcd_committed),
      .tcd_cfg_pending(pending[RBX_GRP_TCD]),
      .tcd_cfg_ack(ack[RBX_GRP_TCD]),
      .tcd_stat_data(tcd_stat),
      .meas_cfg_shadow(meas_shadow),
      .meas_cfg_committed(meas_committed),
      .meas_cfg_pending(pending[RBX_GRP_MEAS]),
      .meas_cfg_ack(ack[RBX_GRP_MEAS]),
      .meas_stat_data(meas_stat),
      .meas_stat_rd(meas_stat_rd),
      .meas_stat_rd_index(meas_stat_rd_index),
      .ddc1_cfg_shadow(ddc1_shadow),
      .ddc1_cfg_committed(ddc1_committed),
      .ddc1_cfg_pending(pending[GRPS+RBX_GRP_DDC]),
      .ddc1_cfg_ack(ack[GRPS+RBX_GRP_DDC]),
      .ddc1_stat_data(ddc1_stat),
      .agc1_cfg_shadow(agc1_shadow),
      .agc1_cfg_committed(agc1_committed),
      .agc1_cfg_pending(pending[GRPS+RBX_GRP_AGC]),
      .agc1_cfg_ack(ack[GRPS+RBX_GRP_AGC]),
      .agc1_stat_data(agc1_stat),
      .acq1_cfg_shadow(acq1_shadow),
      .acq1_cfg_committed(acq1_committed),
      .acq1_cfg_pending(pending[GRPS+RBX_GRP_ACQ]),
      .acq1_cfg_ack(ack[GRPS+RBX_GRP_ACQ]),
      .acq1_stat_data(acq1_stat),
      .cpll1_cfg_shadow(cpll1_shadow),
      .cpll1_cfg_committed(cpll1_committed),
      .cpll1_cfg_pending(pending[GRPS+RBX_GRP_CPLL]),
      .cpll1_cfg_ack(ack[GRPS+RBX_GRP_CPLL]),
      .cpll1_stat_data(cpll1_stat),
      .tcd1_cfg_shadow(tcd1_shadow),
      .tcd1_cfg_committed(tcd1_committed),
      .tcd1_cfg_pending(pending[GRPS+RBX_GRP_TCD]),
      .tcd1_cfg_ack(ack[GRPS+RBX_GRP_TCD]),
      .tcd1_stat_data(tcd1_stat),
      .ref_cfg_shadow(ref_shadow),
      .ref_cfg_committed(ref_committed),
      .ref_cfg_pending(pending[RBX_GRP_REF]),
      .ref_cfg_ack(ack[RBX_GRP_REF]),
      .ref_stat_data(ref_stat),
      .evt1(evt1),
      .chan_reset(chan_reset)
  );

  // channel 1's slots without a group
  for (genvar s = GRPS; s < SLOTS; s++) begin : g_no_group
    if (!(s - GRPS inside {RBX_GRP_DDC, RBX_GRP_AGC, RBX_GRP_ACQ, RBX_GRP_CPLL, RBX_GRP_TCD})) begin : g_tie
      assign pending[s] = 1'b0;
      assign ack[s] = 1'b0;
    end
  end

  // Channel 1's and the reference stand-ins are live in both CHANNELS values, so a refused
  // access with CHANNELS = 1 is seen to return zero against non-zero status words.
  rbx_regs_stub #(
      .NCFG(RBX_REF_NCFG),
      .NSTAT(RBX_REF_NSTAT),
      .CFG_RESET(RBX_REF_CFG_RESET),
      .TAG(8'h0C)
  ) u_ref (
      .clk(clk),
      .rst_n(core_rst_n),
      .stat_rst_n(core_rst_n),
      .cfg_shadow(ref_shadow),
      .cfg_committed(ref_committed),
      .cfg_reload(cfg_reload),
      .cfg_pending(pending[RBX_GRP_REF]),
      .cfg_ack(ack[RBX_GRP_REF]),
      .stat_data(ref_stat),
      .boundary(bnd[RBX_GRP_REF])
  );

  rbx_regs_stub #(
      .NCFG(RBX_DDC_NCFG),
      .NSTAT(RBX_DDC_NSTAT),
      .CFG_RESET(RBX_DDC_CFG_RESET),
      .TAG(8'h11)
  ) u_ddc1 (
      .clk(clk),
      .rst_n(core_rst_n),
      .stat_rst_n(chan_rst_n[1]),
      .cfg_shadow(ddc1_shadow),
      .cfg_committed(ddc1_committed),
      .cfg_reload(cfg_reload),
      .cfg_pending(pending[GRPS+RBX_GRP_DDC]),
      .cfg_ack(ack[GRPS+RBX_GRP_DDC]),
      .stat_data(ddc1_stat),
      .boundary(bnd[GRPS+RBX_GRP_DDC])
  );

  rbx_regs_stub #(
      .NCFG(RBX_AGC_NCFG),
      .NSTAT(RBX_AGC_NSTAT),
      .CFG_RESET(RBX_AGC_CFG_RESET),
      .TAG(8'h12)
  ) u_agc1 (
      .clk(clk),
      .rst_n(core_rst_n),
      .stat_rst_n(chan_rst_n[1]),
      .cfg_shadow(agc1_shadow),
      .cfg_committed(agc1_committed),
      .cfg_reload(cfg_reload),
      .cfg_pending(pending[GRPS+RBX_GRP_AGC]),
      .cfg_ack(ack[GRPS+RBX_GRP_AGC]),
      .stat_data(agc1_stat),
      .boundary(bnd[GRPS+RBX_GRP_AGC])
  );

  rbx_regs_stub #(
      .NCFG(RBX_ACQ_NCFG),
      .NSTAT(RBX_ACQ_NSTAT),
      .CFG_RESET(RBX_ACQ_CFG_RESET),
      .TAG(8'h13)
  ) u_acq1 (
      .clk(clk),
      .rst_n(core_rst_n),
      .stat_rst_n(chan_rst_n[1]),
      .cfg_shadow(acq1_shadow),
      .cfg_committed(acq1_committed),
      .cfg_reload(cfg_reload),
      .cfg_pending(pending[GRPS+RBX_GRP_ACQ]),
      .cfg_ack(ack[GRPS+RBX_GRP_ACQ]),
      .stat_data(acq1_stat),
      .boundary(bnd[GRPS+RBX_GRP_ACQ])
  );

  rbx_regs_stub #(
      .NCFG(RBX_CPLL_NCFG),
      .NSTAT(RBX_CPLL_NSTAT),
      .CFG_RESET(RBX_CPLL_CFG_RESET),
      .TAG(8'h14)
  ) u_cpll1 (
      .clk(clk),
      .rst_n(core_rst_n),
      .stat_rst_n(chan_rst_n[1]),
      .cfg_shadow(cpll1_shadow),
      .cfg_committed(cpll1_committed),
      .cfg_reload(cfg_reload),
      .cfg_pending(pending[GRPS+RBX_GRP_CPLL]),
      .cfg_ack(ack[GRPS+RBX_GRP_CPLL]),
      .stat_data(cpll1_stat),
      .boundary(bnd[GRPS+RBX_GRP_CPLL])
  );

  rbx_regs_stub #(
      .NCFG(RBX_TCD_NCFG),
      .NSTAT(RBX_TCD_NSTAT),
      .CFG_RESET(RBX_TCD_CFG_RESET),
      .TAG(8'h16)
  ) u_tcd1 (
      .clk(clk),
      .rst_n(core_rst_n),
      .stat_rst_n(chan_rst_n[1]),
      .cfg_shadow(tcd1_shadow),
      .cfg_committed(tcd1_committed),
      .cfg_reload(cfg_reload),
      .cfg_pending(pending[GRPS+RBX_GRP_TCD]),
      .cfg_ack(ack[GRPS+RBX_GRP_TCD]),
      .stat_data(tcd1_stat),
      .boundary(bnd[GRPS+RBX_GRP_TCD])
  );

  // stand-in units
  rbx_regs_stub #(
      .NCFG(RBX_MEAS_NCFG),
      .NSTAT(RBX_MEAS_NSTAT),
      .CFG_RESET(RBX_MEAS_CFG_RESET),
      .TAG(8'h0B)
  ) u_meas (
      .clk(clk),
      .rst_n(core_rst_n),
      .stat_rst_n(core_rst_n),
      .cfg_shadow(meas_shadow),
      .cfg_committed(meas_committed),
      .cfg_reload(cfg_reload),
      .cfg_pending(pending[RBX_GRP_MEAS]),
      .cfg_ack(ack[RBX_GRP_MEAS]),
      .stat_data(meas_stat),
      .boundary(bnd[RBX_GRP_MEAS])
  );

  // The MEAS status-read strobe marks exactly the accepted reads of MEAS status words.
  wire meas_rd_expect = psel && penable && !pwrite && pready && !pslverr &&
      !paddr[12] && paddr[11:8] == RBX_BLK_MEAS && paddr[7:2] >= RBX_STAT_OFFSET;
  int meas_rd_strobes = 0;

  always @(posedge clk) begin
    if (meas_stat_rd !== meas_rd_expect ||
        (meas_rd_expect && meas_stat_rd_index !== 5'(paddr[7:2] - RBX_STAT_OFFSET))) begin
      $fatal(1, "TEST FAILED: meas_stat_rd %b index %0d for paddr 0x%04x", meas_stat_rd,
             meas_stat_rd_index, paddr);
    end
    if (meas_stat_rd) meas_rd_strobes++;
  end

  rbx_regs_stub #(
      .NCFG(RBX_DDC_NCFG),
      .NSTAT(RBX_DDC_NSTAT),
      .CFG_RESET(RBX_DDC_CFG_RESET),
      .TAG(8'h01)
  ) u_ddc (
      .clk(clk),
      .rst_n(core_rst_n),
      .stat_rst_n(chan_rst_n[0]),
      .cfg_shadow(ddc_shadow),
      .cfg_committed(ddc_committed),
      .cfg_reload(cfg_reload),
      .cfg_pending(pending[RBX_GRP_DDC]),
      .cfg_ack(ack[RBX_GRP_DDC]),
      .stat_data(ddc_stat),
      .boundary(bnd[RBX_GRP_DDC])
  );

  rbx_regs_stub #(
      .NCFG(RBX_AGC_NCFG),
      .NSTAT(RBX_AGC_NSTAT),
      .CFG_RESET(RBX_AGC_CFG_RESET),
      .TAG(8'h02)
  ) u_agc (
      .clk(clk),
      .rst_n(core_rst_n),
      .stat_rst_n(chan_rst_n[0]),
      .cfg_shadow(agc_shadow),
      .cfg_committed(agc_committed),
      .cfg_reload(cfg_reload),
      .cfg_pending(pending[RBX_GRP_AGC]),
      .cfg_ack(ack[RBX_GRP_AGC]),
      .stat_data(agc_stat),
      .boundary(bnd[RBX_GRP_AGC])
  );

  rbx_regs_stub #(
      .NCFG(RBX_RGEN_NCFG),
      .NSTAT(RBX_RGEN_NSTAT),
      .CFG_RESET(RBX_RGEN_CFG_RESET),
      .TAG(8'h09)
  ) u_rgen (
      .clk(clk),
      .rst_n(core_rst_n),
      .stat_rst_n(core_rst_n),
      .cfg_shadow(rgen_shadow),
      .cfg_committed(rgen_committed),
      .cfg_reload(cfg_reload),
      .cfg_pending(pending[RBX_GRP_RGEN]),
      .cfg_ack(ack[RBX_GRP_RGEN]),
      .stat_data(rgen_stat),
      .boundary(bnd[RBX_GRP_RGEN])
  );

  rbx_regs_stub #(
      .NCFG(RBX_RDLL_NCFG),
      .NSTAT(RBX_RDLL_NSTAT),
      .CFG_RESET(RBX_RDLL_CFG_RESET),
      .TAG(8'h08)
  ) u_rdll (
      .clk(clk),
      .rst_n(core_rst_n),
      .stat_rst_n(core_rst_n),
      .cfg_shadow(rdll_shadow),
      .cfg_committed(rdll_committed),
      .cfg_reload(cfg_reload),
      .cfg_pending(pending[RBX_GRP_RDLL]),
      .cfg_ack(ack[RBX_GRP_RDLL]),
      .stat_data(rdll_stat),
      .boundary(bnd[RBX_GRP_RDLL])
  );

  rbx_regs_stub #(
      .NCFG(RBX_RACQ_NCFG),
      .NSTAT(RBX_RACQ_NSTAT),
      .CFG_RESET(RBX_RACQ_CFG_RESET),
      .TAG(8'h07)
  ) u_racq (
      .clk(clk),
      .rst_n(core_rst_n),
      .stat_rst_n(core_rst_n),
      .cfg_shadow(racq_shadow),
      .cfg_committed(racq_committed),
      .cfg_reload(cfg_reload),
      .cfg_pending(pending[RBX_GRP_RACQ]),
      .cfg_ack(ack[RBX_GRP_RACQ]),
      .stat_data(racq_stat),
      .boundary(bnd[RBX_GRP_RACQ])
  );

  rbx_regs_stub #(
      .NCFG(RBX_ACQ_NCFG),
      .NSTAT(RBX_ACQ_NSTAT),
      .CFG_RESET(RBX_ACQ_CFG_RESET),
      .TAG(8'h03)
  ) u_acq (
      .clk(clk),
      .rst_n(core_rst_n),
      .stat_rst_n(chan_rst_n[0]),
      .cfg_shadow(acq_shadow),
      .cfg_committed(acq_committed),
      .cfg_reload(cfg_reload),
      .cfg_pending(pending[RBX_GRP_ACQ]),
      .cfg_ack(ack[RBX_GRP_ACQ]),
      .stat_data(acq_stat),
      .boundary(bnd[RBX_GRP_ACQ])
  );

  rbx_regs_stub #(
      .NCFG(RBX_CPLL_NCFG),
      .NSTAT(RBX_CPLL_NSTAT),
      .CFG_RESET(RBX_CPLL_CFG_RESET),
      .TAG(8'h04)
  ) u_cpll (
      .clk(clk),
      .rst_n(core_rst_n),
      .stat_rst_n(chan_rst_n[0]),
      .cfg_shadow(cpll_shadow),
      .cfg_committed(cpll_committed),
      .cfg_reload(cfg_reload),
      .cfg_pending(pending[RBX_GRP_CPLL]),
      .cfg_ack(ack[RBX_GRP_CPLL]),
      .stat_data(cpll_stat),
      .boundary(bnd[RBX_GRP_CPLL])
  );

  rbx_regs_stub #(
      .NCFG(RBX_XNCO_NCFG),
      .NSTAT(RBX_XNCO_NSTAT),
      .CFG_RESET(RBX_XNCO_CFG_RESET),
      .TAG(8'h05)
  ) u_xnco (
      .clk(clk),
      .rst_n(core_rst_n),
      .stat_rst_n(core_rst_n),
      .cfg_shadow(xnco_shadow),
      .cfg_committed(xnco_committed),
      .cfg_reload(cfg_reload),
      .cfg_pending(pending[RBX_GRP_XNCO]),
      .cfg_ack(ack[RBX_GRP_XNCO]),
      .stat_data(xnco_stat),
      .boundary(bnd[RBX_GRP_XNCO])
  );

  rbx_regs_stub #(
      .NCFG(RBX_DLMOD_NCFG),
      .NSTAT(RBX_DLMOD_NSTAT),
      .CFG_RESET(RBX_DLMOD_CFG_RESET),
      .TAG(8'h0A)
  ) u_dlmod (
      .clk(clk),
      .rst_n(core_rst_n),
      .stat_rst_n(core_rst_n),
      .cfg_shadow(dlmod_shadow),
      .cfg_committed(dlmod_committed),
      .cfg_reload(cfg_reload),
      .cfg_pending(pending[RBX_GRP_DLMOD]),
      .cfg_ack(ack[RBX_GRP_DLMOD]),
      .stat_data(dlmod_stat),
      .boundary(bnd[RBX_GRP_DLMOD])
  );

  rbx_regs_stub #(
      .NCFG(RBX_TCD_NCFG),
      .NSTAT(RBX_TCD_NSTAT),
      .CFG_RESET(RBX_TCD_CFG_RESET),
      .TAG(8'h06)
  ) u_tcd (
      .clk(clk),
      .rst_n(core_rst_n),
      .stat_rst_n(chan_rst_n[0]),
      .cfg_shadow(tcd_shadow),
      .cfg_committed(tcd_committed),
      .cfg_reload(cfg_reload),
      .cfg_pending(pending[RBX_GRP_TCD]),
      .cfg_ack(ack[RBX_GRP_TCD]),
      .stat_data(tcd_stat),
      .boundary(bnd[RBX_GRP_TCD])
  );

  // group tables
  int ncfg[SLOTS];
  int nstat[SLOTS];
  bit present[SLOTS];
  logic [3:0] block_of[SLOTS];
  logic [31:0] reset_word[SLOTS][WORDS];
  logic [31:0] stat_reset[SLOTS][WORDS];
  logic [31:0] dut_shadow[SLOTS][WORDS];
  logic [31:0] dut_committed[SLOTS][WORDS];
  logic [31:0] unit_stat[SLOTS][WORDS];
  logic [31:0] unit_active[SLOTS][WORDS];

  initial begin
    for (int g = 0; g < SLOTS; g++) begin
      ncfg[g] = 0;
      nstat[g] = 0;
      present[g] = 1'b0;
      block_of[g] = 4'hF;
      for (int k = 0; k < WORDS; k++) begin
        reset_word[g][k] = '0;
        stat_reset[g][k] = '0;
      end
    end
    ncfg[RBX_GRP_DDC] = RBX_DDC_NCFG;
    ncfg[RBX_GRP_AGC] = RBX_AGC_NCFG;
    ncfg[RBX_GRP_TCD] = RBX_TCD_NCFG;
    ncfg[RBX_GRP_RGEN] = RBX_RGEN_NCFG;
    ncfg[RBX_GRP_RDLL] = RBX_RDLL_NCFG;
    ncfg[RBX_GRP_RACQ] = RBX_RACQ_NCFG;
    ncfg[RBX_GRP_ACQ] = RBX_ACQ_NCFG;
    ncfg[RBX_GRP_CPLL] = RBX_CPLL_NCFG;
    ncfg[RBX_GRP_XNCO] = RBX_XNCO_NCFG;
    ncfg[RBX_GRP_DLMOD] = RBX_DLMOD_NCFG;
    ncfg[RBX_GRP_MEAS] = RBX_MEAS_NCFG;
    nstat[RBX_GRP_DDC] = RBX_DDC_NSTAT;
    nstat[RBX_GRP_AGC] = RBX_AGC_NSTAT;
    nstat[RBX_GRP_RGEN] = RBX_RGEN_NSTAT;
    nstat[RBX_GRP_RDLL] = RBX_RDLL_NSTAT;
    nstat[RBX_GRP_RACQ] = RBX_RACQ_NSTAT;
    nstat[RBX_GRP_ACQ] = RBX_ACQ_NSTAT;
    nstat[RBX_GRP_CPLL] = RBX_CPLL_NSTAT;
    nstat[RBX_GRP_XNCO] = RBX_XNCO_NSTAT;
    nstat[RBX_GRP_DLMOD] = RBX_DLMOD_NSTAT;
    nstat[RBX_GRP_MEAS] = RBX_MEAS_NSTAT;
    nstat[RBX_GRP_TCD] = RBX_TCD_NSTAT;
    block_of[RBX_GRP_DDC] = RBX_BLK_DDC;
    block_of[RBX_GRP_AGC] = RBX_BLK_AGC;
    block_of[RBX_GRP_ACQ] = RBX_BLK_ACQ;
    block_of[RBX_GRP_CPLL] = RBX_BLK_CPLL;
    block_of[RBX_GRP_XNCO] = RBX_BLK_XNCO;
    block_of[RBX_GRP_TCD] = RBX_BLK_TCD;
    block_of[RBX_GRP_RACQ] = RBX_BLK_RACQ;
    block_of[RBX_GRP_RDLL] = RBX_BLK_RDLL;
    block_of[RBX_GRP_RGEN] = RBX_BLK_RGEN;
    block_of[RBX_GRP_DLMOD] = RBX_BLK_DLMOD;
    block_of[RBX_GRP_MEAS] = RBX_BLK_MEAS;
    present[RBX_GRP_DDC] = 1'b1;
    present[RBX_GRP_AGC] = 1'b1;
    present[RBX_GRP_RGEN] = (BUILD != RBX_BUILD_CMDRX);
    present[RBX_GRP_RDLL] = (BUILD == RBX_BUILD_REGEN);
    present[RBX_GRP_RACQ] = (BUILD == RBX_BUILD_REGEN);
    present[RBX_GRP_ACQ] = 1'b1;
    present[RBX_GRP_CPLL] = 1'b1;
    present[RBX_GRP_XNCO] = (BUILD != RBX_BUILD_CMDRX);
    present[RBX_GRP_DLMOD] = (BUILD != RBX_BUILD_CMDRX);
    present[RBX_GRP_MEAS] = 1'b1;
    present[RBX_GRP_TCD] = 1'b1;
    for (int k = 0; k < RBX_DDC_NCFG; k++) reset_word[RBX_GRP_DDC][k] = RBX_DDC_CFG_RESET[32*k+:32];
    for (int k = 0; k < RBX_AGC_NCFG; k++) reset_word[RBX_GRP_AGC][k] = RBX_AGC_CFG_RESET[32*k+:32];
    for (int k = 0; k < RBX_ACQ_NCFG; k++) reset_word[RBX_GRP_ACQ][k] = RBX_ACQ_CFG_RESET[32*k+:32];
    for (int k = 0; k < RBX_RGEN_NCFG; k++)
    reset_word[RBX_GRP_RGEN][k] = RBX_RGEN_CFG_RESET[32*k+:32];
    for (int k = 0; k < RBX_RDLL_NCFG; k++)
    reset_word[RBX_GRP_RDLL][k] = RBX_RDLL_CFG_RESET[32*k+:32];
    for (int k = 0; k < RBX_RACQ_NCFG; k++)
    reset_word[RBX_GRP_RACQ][k] = RBX_RACQ_CFG_RESET[32*k+:32];
    for (int k = 0; k < RBX_CPLL_NCFG; k++)
    reset_word[RBX_GRP_CPLL][k] = RBX_CPLL_CFG_RESET[32*k+:32];
    for (int k = 0; k < RBX_XNCO_NCFG; k++)
    reset_word[RBX_GRP_XNCO][k] = RBX_XNCO_CFG_RESET[32*k+:32];
    for (int k = 0; k < RBX_DLMOD_NCFG; k++)
    reset_word[RBX_GRP_DLMOD][k] = RBX_DLMOD_CFG_RESET[32*k+:32];
    for (int k = 0; k < RBX_MEAS_NCFG; k++)
    reset_word[RBX_GRP_MEAS][k] = RBX_MEAS_CFG_RESET[32*k+:32];
    for (int k = 0; k < RBX_TCD_NCFG; k++) reset_word[RBX_GRP_TCD][k] = RBX_TCD_CFG_RESET[32*k+:32];
    ncfg[RBX_GRP_REF] = RBX_REF_NCFG;
    nstat[RBX_GRP_REF] = RBX_REF_NSTAT;
    block_of[RBX_GRP_REF] = RBX_BLK_REF;
    present[RBX_GRP_REF] = DUAL;
    for (int k = 0; k < RBX_REF_NCFG; k++) reset_word[RBX_GRP_REF][k] = RBX_REF_CFG_RESET[32*k+:32];

    // Status words in reset, as the register pages give them, and zero where they give none. The
    // AGC word on agc_gain is INIT (0) in reset, so AGC STATE has WORD_LIMIT set.
    stat_reset[RBX_GRP_AGC][0] = 32'h0000_2000;
    stat_reset[RBX_GRP_CPLL][0] = 32'h0000_0300;
    stat_reset[RBX_GRP_TCD][0] = 32'h0000_0004;
    // BUILD field of RGEN STATE and MEAS STATE (word 47)
    stat_reset[RBX_GRP_RGEN][0] = 32'(BUILD) << 4;
    stat_reset[RBX_GRP_MEAS][15] = 32'(BUILD) << 4;

    for (int g = 0; g < GRPS; g++) begin
      if (!(g inside {RBX_GRP_DDC, RBX_GRP_AGC, RBX_GRP_ACQ, RBX_GRP_CPLL, RBX_GRP_TCD})) continue;
      ncfg[GRPS+g] = ncfg[g];
      nstat[GRPS+g] = nstat[g];
      block_of[GRPS+g] = block_of[g];
      present[GRPS+g] = DUAL;
      for (int k = 0; k < WORDS; k++) begin
        reset_word[GRPS+g][k] = reset_word[g][k];
        stat_reset[GRPS+g][k] = stat_reset[g][k];
      end
    end
  end

  always_comb begin
    for (int g = 0; g < SLOTS; g++) begin
      for (int k = 0; k < WORDS; k++) begin
        dut_shadow[g][k] = '0;
        dut_committed[g][k] = '0;
        unit_stat[g][k] = '0;
        unit_active[g][k] = '0;
      end
    end
    for (int k = 0; k < RBX_DDC_NCFG; k++) begin
      dut_shadow[RBX_GRP_DDC][k] = ddc_shadow[32*k+:32];
      dut_committed[RBX_GRP_DDC][k] = ddc_committed[32*k+:32];
      unit_active[RBX_GRP_DDC][k] = u_ddc.active_q[32*k+:32];
    end
    for (int k = 0; k < RBX_AGC_NCFG; k++) begin
      dut_shadow[RBX_GRP_AGC][k] = agc_shadow[32*k+:32];
      dut_committed[RBX_GRP_AGC][k] = agc_committed[32*k+:32];
      unit_active[RBX_GRP_AGC][k] = u_agc.active_q[32*k+:32];
    end
    for (int k = 0; k < RBX_RGEN_NCFG; k++) begin
      dut_shadow[RBX_GRP_RGEN][k] = rgen_shadow[32*k+:32];
      dut_committed[RBX_GRP_RGEN][k] = rgen_committed[32*k+:32];
      unit_active[RBX_GRP_RGEN][k] = u_rgen.active_q[32*k+:32];
    end
    for (int k = 0; k < RBX_RDLL_NCFG; k++) begin
      dut_shadow[RBX_GRP_RDLL][k] = rdll_shadow[32*k+:32];
      dut_committed[RBX_GRP_RDLL][k] = rdll_committed[32*k+:32];
      unit_active[RBX_GRP_RDLL][k] = u_rdll.active_q[32*k+:32];
    end
    for (int k = 0; k < RBX_RACQ_NCFG; k++) begin
      dut_shadow[RBX_GRP_RACQ][k] = racq_shadow[32*k+:32];
      dut_committed[RBX_GRP_RACQ][k] = racq_committed[32*k+:32];
      unit_active[RBX_GRP_RACQ][k] = u_racq.active_q[32*k+:32];
    end
    for (int k = 0; k < RBX_ACQ_NCFG; k++) begin
      dut_shadow[RBX_GRP_ACQ][k] = acq_shadow[32*k+:32];
      dut_committed[RBX_GRP_ACQ][k] = acq_committed[32*k+:32];
      unit_active[RBX_GRP_ACQ][k] = u_acq.active_q[32*k+:32];
    end
    for (int k = 0; k < RBX_CPLL_NCFG; k++) begin
      dut_shadow[RBX_GRP_CPLL][k] = cpll_shadow[32*k+:32];
      dut_committed[RBX_GRP_CPLL][k] = cpll_committed[32*k+:32];
      unit_active[RBX_GRP_CPLL][k] = u_cpll.active_q[32*k+:32];
    end
    for (int k = 0; k < RBX_XNCO_NCFG; k++) begin
      dut_shadow[RBX_GRP_XNCO][k] = xnco_shadow[32*k+:32];
      dut_committed[RBX_GRP_XNCO][k] = xnco_committed[32*k+:32];
      unit_active[RBX_GRP_XNCO][k] = u_xnco.active_q[32*k+:32];
    end
    for (int k = 0; k < RBX_DLMOD_NCFG; k++) begin
      dut_shadow[RBX_GRP_DLMOD][k] = dlmod_shadow[32*k+:32];
      dut_committed[RBX_GRP_DLMOD][k] = dlmod_committed[32*k+:32];
      unit_active[RBX_GRP_DLMOD][k] = u_dlmod.active_q[32*k+:32];
    end
    for (int k = 0; k < RBX_MEAS_NCFG; k++) begin
      dut_shadow[RBX_GRP_MEAS][k] = meas_shadow[32*k+:32];
      dut_committed[RBX_GRP_MEAS][k] = meas_committed[32*k+:32];
      unit_active[RBX_GRP_MEAS][k] = u_meas.active_q[32*k+:32];
    end
    for (int k = 0; k < RBX_TCD_NCFG; k++) begin
      dut_shadow[RBX_GRP_TCD][k] = tcd_shadow[32*k+:32];
      dut_committed[RBX_GRP_TCD][k] = tcd_committed[32*k+:32];
      unit_active[RBX_GRP_TCD][k] = u_tcd.active_q[32*k+:32];
    end
    for (int k = 0; k < RBX_DDC_NSTAT; k++) unit_stat[RBX_GRP_DDC][k] = ddc_stat[32*k+:32];
    for (int k = 0; k < RBX_AGC_NSTAT; k++) unit_stat[RBX_GRP_AGC][k] = agc_stat[32*k+:32];
    for (int k = 0; k < RBX_RGEN_NSTAT; k++) unit_stat[RBX_GRP_RGEN][k] = rgen_stat[32*k+:32];
    for (int k = 0; k < RBX_RDLL_NSTAT; k++) unit_stat[RBX_GRP_RDLL][k] = rdll_stat[32*k+:32];
    for (int k = 0; k < RBX_RACQ_NSTAT; k++) unit_stat[RBX_GRP_RACQ][k] = racq_stat[32*k+:32];
    for (int k = 0; k < RBX_ACQ_NSTAT; k++) unit_stat[RBX_GRP_ACQ][k] = acq_stat[32*k+:32];
    for (int k = 0; k < RBX_CPLL_NSTAT; k++) unit_stat[RBX_GRP_CPLL][k] = cpll_stat[32*k+:32];
    for (int k = 0; k < RBX_XNCO_NSTAT; k++) unit_stat[RBX_GRP_XNCO][k] = xnco_stat[32*k+:32];
    for (int k = 0; k < RBX_DLMOD_NSTAT; k++) unit_stat[RBX_GRP_DLMOD][k] = dlmod_stat[32*k+:32];
    for (int k = 0; k < RBX_MEAS_NSTAT; k++) unit_stat[RBX_GRP_MEAS][k] = meas_stat[32*k+:32];
    for (int k = 0; k < RBX_TCD_NSTAT; k++) unit_stat[RBX_GRP_TCD][k] = tcd_stat[32*k+:32];
    for (int k = 0; k < RBX_REF_NCFG; k++) begin
      dut_shadow[RBX_GRP_REF][k] = ref_shadow[32*k+:32];
      dut_committed[RBX_GRP_REF][k] = ref_committed[32*k+:32];
      unit_active[RBX_GRP_REF][k] = u_ref.active_q[32*k+:32];
    end
    for (int k = 0; k < RBX_REF_NSTAT; k++) unit_stat[RBX_GRP_REF][k] = ref_stat[32*k+:32];
    for (int k = 0; k < RBX_DDC_NCFG; k++) begin
      dut_shadow[GRPS+RBX_GRP_DDC][k] = ddc1_shadow[32*k+:32];
      dut_committed[GRPS+RBX_GRP_DDC][k] = ddc1_committed[32*k+:32];
      unit_active[GRPS+RBX_GRP_DDC][k] = u_ddc1.active_q[32*k+:32];
    end
    for (int k = 0; k < RBX_AGC_NCFG; k++) begin
      dut_shadow[GRPS+RBX_GRP_AGC][k] = agc1_shadow[32*k+:32];
      dut_committed[GRPS+RBX_GRP_AGC][k] = agc1_committed[32*k+:32];
      unit_active[GRPS+RBX_GRP_AGC][k] = u_agc1.active_q[32*k+:32];
    end
    for (int k = 0; k < RBX_ACQ_NCFG; k++) begin
      dut_shadow[GRPS+RBX_GRP_ACQ][k] = acq1_shadow[32*k+:32];
      dut_committed[GRPS+RBX_GRP_ACQ][k] = acq1_committed[32*k+:32];
      unit_active[GRPS+RBX_GRP_ACQ][k] = u_acq1.active_q[32*k+:32];
    end
    for (int k = 0; k < RBX_CPLL_NCFG; k++) begin
      dut_shadow[GRPS+RBX_GRP_CPLL][k] = cpll1_shadow[32*k+:32];
      dut_committed[GRPS+RBX_GRP_CPLL][k] = cpll1_committed[32*k+:32];
      unit_active[GRPS+RBX_GRP_CPLL][k] = u_cpll1.active_q[32*k+:32];
    end
    for (int k = 0; k < RBX_TCD_NCFG; k++) begin
      dut_shadow[GRPS+RBX_GRP_TCD][k] = tcd1_shadow[32*k+:32];
      dut_committed[GRPS+RBX_GRP_TCD][k] = tcd1_committed[32*k+:32];
      unit_active[GRPS+RBX_GRP_TCD][k] = u_tcd1.active_q[32*k+:32];
    end
    for (int k = 0; k < RBX_DDC_NSTAT; k++) unit_stat[GRPS+RBX_GRP_DDC][k] = ddc1_stat[32*k+:32];
    for (int k = 0; k < RBX_AGC_NSTAT; k++) unit_stat[GRPS+RBX_GRP_AGC][k] = agc1_stat[32*k+:32];
    for (int k = 0; k < RBX_ACQ_NSTAT; k++) unit_stat[GRPS+RBX_GRP_ACQ][k] = acq1_stat[32*k+:32];
    for (int k = 0; k < RBX_CPLL_NSTAT; k++)
    unit_stat[GRPS+RBX_GRP_CPLL][k] = cpll1_stat[32*k+:32];
    for (int k = 0; k < RBX_TCD_NSTAT; k++) unit_stat[GRPS+RBX_GRP_TCD][k] = tcd1_stat[32*k+:32];
  end

  // test control
  string test_name = "regs";
  longint unsigned cycles = 0;
  longint unsigned watchdog = 200000;
  int accesses = 0;
  int errors_seen = 0;

  task automatic fail(input string reason);
    $fatal(1, "TEST FAILED: %s: %s", test_name, reason);
  endtask

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > watchdog) fail($sformatf("watchdog after %0d clocks", cycles));
  end

  // reference model of the register map
  logic [31:0] m_shadow[SLOTS][WORDS];
  logic [31:0] m_committed[SLOTS][WORDS];
  bit m_pending[SLOTS];
  logic [RBX_FLAG_N-1:0] m_flags;
  logic [RBX_FLAG_N-1:0] m_irq_en;
  logic [RBX_FLAG_N-1:0] m_flags1;
  logic [RBX_FLAG_N-1:0] m_irq_en1;
  logic [31:0] m_scratch;
  logic [1:0] m_chan_reset;
  bit m_irq;
  bit model_on = 1'b0;

  function automatic int group_of_block(input logic [3:0] blk);
    for (int g = 0; g < GRPS; g++) if (block_of[g] == blk) return g;
    return -1;
  endfunction

  // K1 pair of the carrier shadow within K1_track / 4 <= K1_wide <= 4^8 K1_track, in exact reals
  function automatic real k1_value(input logic [31:0] word);
    return real'(word[RBX_CPLL_K_MANT_LSB+:RBX_CPLL_K_MANT_W]) *
        2.0 ** (-real'(word[RBX_CPLL_K_SHIFT_LSB+:RBX_CPLL_K_SHIFT_W]));
  endfunction

  function automatic bit cpll_k1_legal(input logic [31:0] wide, input logic [31:0] track);
    real w = k1_value(wide);
    real t = k1_value(track);
    return (w <= 65536.0 * t) && (t <= 4.0 * w);
  endfunction

  // Domain of a slot's status words: 0 the core, 1 channel 0, 2 channel 1
  function automatic int stat_domain(input int s);
    if (!((s % GRPS) inside {RBX_GRP_DDC, RBX_GRP_AGC, RBX_GRP_ACQ, RBX_GRP_CPLL, RBX_GRP_TCD}))
      return 0;
    return (s >= GRPS) ? 2 : 1;
  endfunction

  // While the core is in reset, or a channel is held, that domain's status words read their
  // reset values.
  function automatic bit stat_held(input int s);
    int domain = stat_domain(s);
    if (!core_rst_n) return 1'b1;
    return domain > 0 && !chan_rst_n[domain-1];
  endfunction

  function automatic logic [31:0] pending_word(input int base = 0);
    logic [31:0] w = '0;
    for (int g = 0; g < GRPS; g++) w[g] = m_pending[base+g] & core_rst_n;
    return w;
  endfunction

  function automatic void model_access(input logic [12:0] addr, input bit write,
                                       input logic [31:0] wdata, input logic [3:0] strb,
                                       output bit err, output logic [31:0] rdata);
    bit page1 = addr[12];
    int base = page1 ? GRPS : 0;
    logic [3:0] blk = addr[11:8];
    logic [7:0] offset = addr[7:0];
    int g;
    int s;
    int k;
    err   = 1'b0;
    rdata = '0;
    if (page1 && !DUAL) begin
      err = 1'b1;
    end else if (blk == RBX_BLK_SYS) begin
      case ({
        4'h0, offset
      })
        RBX_SYS_ID: begin
          err   = write || page1;
          rdata = ID_EXPECT;
        end
        RBX_SYS_COMMIT: begin
          err   = write && (!core_rst_n || (wdata[RBX_GRP_CPLL] &&
              !cpll_k1_legal(m_shadow[base+RBX_GRP_CPLL][RBX_CPLL_W_WIDE_K1],
                             m_shadow[base+RBX_GRP_CPLL][RBX_CPLL_W_TRACK_K1])));
          rdata = pending_word(base);
        end
        RBX_SYS_FLAGS: rdata = 32'(page1 ? m_flags1 : m_flags);
        RBX_SYS_IRQ_EN: rdata = 32'(page1 ? m_irq_en1 : m_irq_en);
        RBX_SYS_IRQ_STATUS: begin
          err   = write;
          rdata = 32'(page1 ? m_flags1 & m_irq_en1 : m_flags & m_irq_en);
        end
        RBX_SYS_SCRATCH: begin
          err   = page1;
          rdata = m_scratch;
        end
        RBX_SYS_STATUS: begin
          err   = write || page1;
          rdata = {31'd0, !core_rst_n};
        end
        RBX_SYS_CHAN_RESET: begin
          err   = page1;
          rdata = 32'(m_chan_reset);
        end
        default: err = 1'b1;
      endcase
    end else begin
      g = group_of_block(blk);
      s = base + g;
      if (g < 0 || !present[s]) begin
        err = 1'b1;
      end else if (offset >= 8'h80) begin
        k = int'(offset - 8'h80) / 4;
        if (k >= nstat[s] || write) err = 1'b1;
        else if (stat_held(s)) rdata = stat_reset[s][k];
        else rdata = unit_stat[s][k];
      end else begin
        k = int'(offset) / 4;
        if (k >= ncfg[s]) err = 1'b1;
        else if (write && m_pending[s] && core_rst_n) err = 1'b1;
        else if (write && g == RBX_GRP_XNCO && (k == RBX_XNCO_W_M || k == RBX_XNCO_W_N) &&
                 wdata[RBX_XNCO_MN_LSB+:RBX_MN_W] == '0)
          err = 1'b1;
        else if (write && g == RBX_GRP_CPLL && k == RBX_CPLL_W_HANDOVER &&
                 wdata[RBX_CPLL_SETTLE_LSB+:RBX_CPLL_SETTLE_W] < RBX_CPLL_SETTLE_MIN)
          err = 1'b1;
        else if (write && g == RBX_GRP_RDLL && k == RBX_RDLL_W_CTRL &&
                 wdata[RBX_RDLL_CTRL_RCLK_LSB+:RBX_RDLL_SEL_W] > RBX_RDLL_RCLK_MAX)
          err = 1'b1;
        else if (write && g == RBX_GRP_REF && k == RBX_REF_W_POLICY &&
                 wdata[RBX_REF_POLICY_MODE_LSB+:RBX_REF_POLICY_MODE_W] == 2'd3)
          err = 1'b1;
        else rdata = m_shadow[s][k];
      end
    end
    if (addr[1:0] != 2'b00) err = 1'b1;
    if (write && strb != 4'hF) err = 1'b1;
    if (err || write) rdata = '0;
  endfunction

  task automatic model_reset();
    for (int g = 0; g < SLOTS; g++) begin
      m_pending[g] = 1'b0;
      for (int k = 0; k < WORDS; k++) begin
        m_shadow[g][k] = reset_word[g][k];
        m_committed[g][k] = reset_word[g][k];
      end
    end
    m_flags = '0;
    m_irq_en = '0;
    m_flags1 = '0;
    m_irq_en1 = '0;
    m_scratch = '0;
    m_chan_reset = '0;
    m_irq = 1'b0;
  endtask

  task automatic model_check();
    bit exp_err;
    logic [31:0] exp_data;
    if (pready !== 1'b1) fail("pready low outside reset");
    if (irq !== m_irq) fail($sformatf("irq %b, expected %b", irq, m_irq));
    if (chan_reset !== m_chan_reset)
      fail($sformatf("chan_reset %b, expected %b", chan_reset, m_chan_reset));
    for (int g = 0; g < SLOTS; g++) begin
      if (pending[g] !== (m_pending[g] & core_rst_n))
        fail($sformatf("group %0d pending %b, expected %b", g, pending[g], m_pending[g] & core_rst_n
             ));
      for (int k = 0; k < ncfg[g]; k++) begin
        if (dut_shadow[g][k] !== m_shadow[g][k])
          fail($sformatf(
               "group %0d shadow word %0d %h, expected %h", g, k, dut_shadow[g][k], m_shadow[g][k]
               ));
        if (dut_committed[g][k] !== m_committed[g][k])
          fail($sformatf(
               "group %0d committed word %0d %h, expected %h",
               g,
               k,
               dut_committed[g][k],
               m_committed[g][k]
               ));
      end
    end
    if (psel && penable) begin
      model_access(paddr, pwrite, pwdata, pstrb, exp_err, exp_data);
      if (pslverr !== exp_err)
        fail($sformatf(
             "%s %h: pslverr %b, expected %b", pwrite ? "write" : "read", paddr, pslverr, exp_err));
      if (prdata !== exp_data)
        fail($sformatf(
             "%s %h: prdata %h, expected %h", pwrite ? "write" : "read", paddr, prdata, exp_data));
    end else begin
      if (pslverr !== 1'b0) fail("pslverr outside an access phase");
    end
  endtask

  task automatic model_step();
    bit exp_err;
    logic [31:0] exp_data;
    bit vis[SLOTS];
    bit take[SLOTS];
    bit set[SLOTS];
    bit page1;
    int base;
    int g;
    int k;
    logic [RBX_FLAG_N-1:0] clear = '0;
    logic [RBX_FLAG_N-1:0] clear1 = '0;
    for (int i = 0; i < SLOTS; i++) begin
      vis[i]  = m_pending[i] & core_rst_n;
      take[i] = vis[i] & ack[i];
      set[i]  = 1'b0;
    end
    for (int i = 0; i < SLOTS; i++)
      if (take[i]) for (int j = 0; j < WORDS; j++) m_committed[i][j] = m_shadow[i][j];
    if (psel && penable) begin
      accesses++;
      model_access(paddr, pwrite, pwdata, pstrb, exp_err, exp_data);
      if (exp_err) errors_seen++;
      page1 = paddr[12];
      base  = page1 ? GRPS : 0;
      if (pwrite && !exp_err) begin
        if (paddr[11:8] == RBX_BLK_SYS) begin
          case ({
            4'h0, paddr[7:0]
          })
            RBX_SYS_COMMIT:
            for (int i = 0; i < GRPS; i++) set[base+i] = pwdata[i] & present[base+i];
            RBX_SYS_FLAGS:
            if (page1) clear1 = pwdata[RBX_FLAG_N-1:0];
            else clear = pwdata[RBX_FLAG_N-1:0];
            RBX_SYS_IRQ_EN:
            if (page1) m_irq_en1 = pwdata[RBX_FLAG_N-1:0] & RBX_FLAG_N'(FLAG1_MASK);
            else m_irq_en = pwdata[RBX_FLAG_N-1:0] & RBX_FLAG_N'(FLAG0_MASK);
            RBX_SYS_SCRATCH: m_scratch = pwdata;
            RBX_SYS_CHAN_RESET: m_chan_reset = 2'(pwdata & CHAN_MASK);
            default: ;
          endcase
        end else begin
          g = base + group_of_block(paddr[11:8]);
          k = int'(paddr[7:0]) / 4;
          m_shadow[g][k] = pwdata;
        end
      end
    end
    for (int i = 0; i < SLOTS; i++)
      m_pending[i] = core_rst_n & ((vis[i] & !take[i]) | (set[i] & !vis[i]));
    m_flags = ((m_flags & ~clear) | evt) & RBX_FLAG_N'(FLAG0_MASK);
    m_flags1 = ((m_flags1 & ~clear1) | evt1) & RBX_FLAG_N'(FLAG1_MASK);
    m_irq = |(m_flags & m_irq_en) || |(m_flags1 & m_irq_en1);
  endtask

  // A unit's active copy equals the committed copy except between a reset and the reload.
  bit reload_due = 1'b1;

  task automatic check_active();
    for (int g = 0; g < SLOTS; g++) begin
      if (!present[g]) continue;
      for (int k = 0; k < ncfg[g]; k++) begin
        if (unit_active[g][k] !== m_committed[g][k])
          fail($sformatf(
               "group %0d active word %0d %h, committed %h",
               g,
               k,
               unit_active[g][k],
               m_committed[g][k]
               ));
      end
    end
  endtask

  always @(posedge clk or negedge apb_rst_n) begin
    if (!apb_rst_n) begin
      model_reset();
      reload_due = 1'b1;
    end else if (model_on) begin
      model_check();
      if (core_rst_n && !reload_due) check_active();
      if (!core_rst_n) reload_due = 1'b1;
      else if (cfg_reload) reload_due = 1'b0;
      model_step();
    end
  end

  // random events and boundaries
  always @(posedge clk) begin
    for (int b = 0; b < RBX_FLAG_N; b++) begin
      evt_random[b]  <= (evt_rate > 0) && ($urandom_range(evt_rate - 1) == 0);
      evt1_random[b] <= (evt1_rate > 0) && ($urandom_range(evt1_rate - 1) == 0);
    end
    for (int g = 0; g < SLOTS; g++)
    bnd_random[g] <= (bnd_period > 0) && ($urandom_range(bnd_period - 1) == 0);
  end

  // APB requester. Signals are driven 1 ns after an edge and dropped by a nonblocking
  // assignment at the last edge, so a transfer that follows at once always wins.
  task automatic apb_xfer(input bit write, input logic [12:0] addr, input logic [31:0] data,
                          input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    #1;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? data : $urandom;
    pstrb = write ? strb : 4'h0;
    @(posedge clk);
    #1;
    penable = 1'b1;
    do @(posedge clk); while (pready !== 1'b1);
    rdata = prdata;
    err   = pslverr;
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  // transfer with boundary and event pulses in its access-phase clock
  task automatic apb_xfer_hook(input bit write, input logic [12:0] addr, input logic [31:0] data,
                               input logic [SLOTS-1:0] bnd_mask,
                               input logic [RBX_FLAG_N-1:0] evt_mask, output logic [31:0] rdata,
                               output bit err);
    #1;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? 4'hF : 4'h0;
    @(posedge clk);
    #1;
    penable   = 1'b1;
    bnd_force = bnd_mask;
    evt_force = evt_mask;
    @(posedge clk);
    rdata = prdata;
    err   = pslverr;
    psel <= 1'b0;
    penable <= 1'b0;
    bnd_force <= '0;
    evt_force <= '0;
  endtask

  task automatic apb_write(input logic [12:0] addr, input logic [31:0] data, output bit err);
    logic [31:0] unused;
    apb_xfer(1'b1, addr, data, 4'hF, unused, err);
  endtask

  task automatic apb_read(input logic [12:0] addr, output logic [31:0] data, output bit err);
    apb_xfer(1'b0, addr, '0, 4'h0, data, err);
  endtask

  task automatic write_expect(input logic [12:0] addr, input logic [31:0] data, input bit exp_err);
    bit err;
    apb_write(addr, data, err);
    if (err !== exp_err)
      fail($sformatf("write %h = %h: pslverr %b, expected %b", addr, data, err, exp_err));
  endtask

  task automatic read_expect(input logic [12:0] addr, input logic [31:0] exp_data,
                             input bit exp_err);
    bit err;
    logic [31:0] data;
    apb_read(addr, data, err);
    if (err !== exp_err || data !== exp_data)
      fail($sformatf(
           "read %h = %h pslverr %b, expected %h pslverr %b", addr, data, err, exp_data, exp_err));
  endtask

  // addresses of a slot's words, on channel 1's page for slots GRPS up
  function automatic logic [12:0] cfg_addr(input int g, input int k);
    return {g >= GRPS, block_of[g], 8'(4 * k)};
  endfunction

  function automatic logic [12:0] stat_addr(input int g, input int k);
    return {g >= GRPS, block_of[g], 8'(8'h80 + 4 * k)};
  endfunction

  function automatic logic [12:0] commit_addr(input int g);
    return {g >= GRPS, RBX_SYS_COMMIT};
  endfunction

  task automatic idle(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_not_pending(input int g, input int limit);
    logic [31:0] data;
    bit err;
    for (int i = 0; i < limit; i++) begin
      apb_read(commit_addr(g), data, err);
      if (!data[g%GRPS]) return;
    end
    fail($sformatf("group %0d still pending after %0d polls", g, limit));
  endtask

  // power-up with both pins low and no clock edge
  task automatic power_up();
    clk_run = 1'b0;
    #1;
    rst_n_pin   = 1'b0;
    presetn_pin = 1'b0;
    #1;
    if (core_rst_n !== 1'b0 || apb_rst_n !== 1'b0) fail("both pins low did not reset at once");
    clk_run  = 1'b1;
    model_on = 1'b1;
    idle(3);
    @(negedge clk);
    rst_n_pin   = 1'b1;
    presetn_pin = 1'b1;
    idle(4);
  endtask

  // random traffic, on channel 1's page too when traffic_page1 is set
  int traffic_skip_group = -1;
  bit traffic_page1 = 1'b0;

  // a K1 word within a few octaves of the limits against another
  function automatic logic [31:0] k1_near(input logic [31:0] other, input bit track);
    int shift = int'(other[RBX_CPLL_K_SHIFT_LSB+:RBX_CPLL_K_SHIFT_W]);
    int octaves = track ? $urandom_range(0, 18) : -$urandom_range(0, 4);
    shift += octaves;
    if (shift < 0) shift = 0;
    if (shift > 63) shift = 63;
    return {10'($urandom), 6'(shift), 16'($urandom)};
  endfunction

  function automatic int random_present_group();
    int g;
    do g = $urandom_range(traffic_page1 ? SLOTS - 1 : GRPS - 1);
    while (!present[g] || g == traffic_skip_group);
    return g;
  endfunction

  task automatic random_access();
    int op = $urandom_range(99);
    int g = random_present_group();
    logic [31:0] data;
    bit err;
    logic [12:0] addr;
    bit page1 = traffic_page1 && $urandom_range(1);
    if (op < 30) begin
      addr = cfg_addr(g, $urandom_range(ncfg[g] - 1));
      data = $urandom;
      if ($urandom_range(3) == 0) data[RBX_MN_W-1:0] = '0;
      if ($urandom_range(1) == 0) data[0] = 1'b1;
      // a K1 near the other set's, so that commits of the carrier group meet both outcomes
      if (g % GRPS == RBX_GRP_CPLL && $urandom_range(1) == 0) begin
        addr = cfg_addr(g, $urandom_range(1) ? RBX_CPLL_W_WIDE_K1 : RBX_CPLL_W_TRACK_K1);
        data = k1_near(m_shadow[g][RBX_CPLL_W_WIDE_K1 + RBX_CPLL_W_TRACK_K1 - int'(addr[7:2])],
                       addr[7:2] == RBX_CPLL_W_TRACK_K1);
      end
      apb_write(addr, data, err);
    end else if (op < 45) begin
      data = $urandom & 32'hFFF;
      if (traffic_skip_group >= 0) data[traffic_skip_group] = 1'b0;
      apb_write({page1, RBX_SYS_COMMIT}, data, err);
    end else if (op < 65) begin
      apb_read(cfg_addr(g, $urandom_range(ncfg[g] - 1)), data, err);
    end else if (op < 72) begin
      apb_read(stat_addr(g, $urandom_range(nstat[g] - 1)), data, err);
    end else if (op < 80) begin
      apb_read({page1, 4'h0, 6'($urandom_range(8)), 2'b00}, data, err);
    end else if (op < 84) begin
      apb_write({page1, RBX_SYS_FLAGS}, $urandom, err);
    end else if (op < 87) begin
      apb_write({page1, RBX_SYS_IRQ_EN}, $urandom, err);
    end else if (op < 89) begin
      apb_write(RBX_SYS_SCRATCH, $urandom, err);
    end else if (op < 94) begin
      do
      addr = {page1, 12'($urandom)};
      while (traffic_skip_group >= 0 && addr[11:8] == block_of[traffic_skip_group]);
      apb_xfer($urandom_range(1), addr, $urandom, 4'($urandom), data, err);
    end else begin
      addr = cfg_addr(g, $urandom_range(ncfg[g] - 1));
      apb_xfer(1'b1, addr, $urandom, 4'($urandom_range(14)), data, err);
    end
    if ($urandom_range(3) == 0) idle($urandom_range(3));
  endtask

  task automatic random_traffic(input int n);
    repeat (n) random_access();
  endtask

  // tests
  `include "rbx_regs_tests.svh"

  // waveform on request
  initial begin
    string vcd_file;
    if ($value$plusargs("vcd=%s", vcd_file)) begin
      $dumpfile(vcd_file);
      $dumpvars(0);
    end
  end

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "regs_random";
    power_up();
    run_test(test_name);
    idle(4);
    if (test_name == "regs_random" && meas_rd_strobes == 0) fail("no MEAS status read was seen");
    $display("%0d clocks, %0d accesses, %0d refused", cycles, accesses, errors_seen);
    $display("TEST PASSED: %s", test_name);
    $finish;
  end

endmodule
