// Ratchaburi-XPDR top level

module rbx_top #(
    parameter integer BUILD    = 0,
    parameter integer CHANNELS = 1
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        presetn,
    input  wire [13:0] adc_data,
    output wire [13:0] dac_data,
    output wire [ 7:0] agc_gain,
    input  wire [12:0] paddr,
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [31:0] pwdata,
    input  wire [ 3:0] pstrb,
    input  wire [ 2:0] pprot,
    output wire [31:0] prdata,
    output wire        pready,
    output wire        pslverr,
    output wire        irq,
    output wire [ 7:0] tc_tdata,
    output wire        tc_tvalid,
    input  wire        tc_tready,
    output wire        tc_bit,
    output wire        tc_clk,
    output wire        tc_lock,
    input  wire        tm_data,
    output wire        tm_clk,
    input  wire        pps,
    input  wire [13:0] adc1_data,
    output wire [ 7:0] agc1_gain,
    output wire [ 7:0] tc1_tdata,
    output wire        tc1_tvalid,
    input  wire        tc1_tready,
    output wire        tc1_bit,
    output wire        tc1_clk,
    output wire        tc1_lock
);

  // verilator lint_off UNUSEDPARAM
  // the include files define more names than the top uses
  `include "rbx_defs.vh"
  `include "rbx_regmap.vh"
  `include "rbx_ddc_regs.vh"
  `include "rbx_agc_regs.vh"
  `include "rbx_acq_regs.vh"
  `include "rbx_cpll_regs.vh"
  `include "rbx_xnco_regs.vh"
  `include "rbx_dlmod_regs.vh"
  `include "rbx_rdll_regs.vh"
  `include "rbx_racq_regs.vh"
  `include "rbx_rgen_regs.vh"
  `include "rbx_tcd_regs.vh"
  `include "rbx_meas_regs.vh"
  `include "rbx_ref_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer HAS_DOWNLINK = (BUILD != RBX_BUILD_CMDRX) ? 1 : 0;
  localparam integer HAS_PN_RANGING = (BUILD == RBX_BUILD_REGEN) ? 1 : 0;

  // A CHANNELS other than 1 or 2 stops elaboration here on a negative replication.
  localparam integer CHANNELS_OK = ((CHANNELS == 1) || (CHANNELS == 2)) ? 1 : 0;
  wire channels_must_be_1_or_2 = |{(2 * CHANNELS_OK - 1) {1'b0}};

  // resets
  wire core_rst_n;
  wire apb_rst_n;
  wire core_live;
  wire apb_live;
  wire [1:0] chan_live;
  wire [1:0] chan_reset;
  wire cfg_reload;

  rbx_rst_ctrl u_rst (
      .clk       (clk),
      .rst_n     (rst_n),
      .presetn   (presetn),
      .chan_hold (chan_reset),
      .core_rst_n(core_rst_n),
      .apb_rst_n (apb_rst_n),
      .core_live (core_live),
      .apb_live  (apb_live),
      .chan_live (chan_live),
      .cfg_reload(cfg_reload)
  );

  // asynchronous inputs
  wire tm_data_sync;
  wire pps_sync;

  rbx_sync #(
      .W(2)
  ) u_in_sync (
      .clk  (clk),
      .rst_n(core_rst_n),
      .d    ({pps, tm_data}),
      .q    ({pps_sync, tm_data_sync})
  );

  // register groups
  wire [32*RBX_DDC_NCFG-1:0] ddc_cfg_shadow;
  wire [32*RBX_DDC_NCFG-1:0] ddc_cfg_committed;
  wire ddc_cfg_pending;
  wire ddc_cfg_ack;
  wire [32*RBX_DDC_NSTAT-1:0] ddc_stat_data;

  wire [32*RBX_AGC_NCFG-1:0] agc_cfg_shadow;
  wire [32*RBX_AGC_NCFG-1:0] agc_cfg_committed;
  wire agc_cfg_pending;
  wire agc_cfg_ack;
  wire [32*RBX_AGC_NSTAT-1:0] agc_stat_data;

  wire [32*RBX_ACQ_NCFG-1:0] acq_cfg_shadow;
  wire [32*RBX_ACQ_NCFG-1:0] acq_cfg_committed;
  wire acq_cfg_pending;
  wire acq_cfg_ack;
  wire [32*RBX_ACQ_NSTAT-1:0] acq_stat_data;

  wire [32*RBX_CPLL_NCFG-1:0] cpll_cfg_shadow;
  wire [32*RBX_CPLL_NCFG-1:0] cpll_cfg_committed;
  wire cpll_cfg_pending;
  wire cpll_cfg_ack;
  wire [32*RBX_CPLL_NSTAT-1:0] cpll_stat_data;

  wire [32*RBX_XNCO_NCFG-1:0] xnco_cfg_shadow;
  wire [32*RBX_XNCO_NCFG-1:0] xnco_cfg_committed;
  wire xnco_cfg_pending;
  wire xnco_cfg_ack;
  wire [32*RBX_XNCO_NSTAT-1:0] xnco_stat_data;

  wire [32*RBX_DLMOD_NCFG-1:0] dlmod_cfg_shadow;
  wire [32*RBX_DLMOD_NCFG-1:0] dlmod_cfg_committed;
  wire dlmod_cfg_pending;
  wire dlmod_cfg_ack;
  wire [32*RBX_DLMOD_NSTAT-1:0] dlmod_stat_data;

  wire [32*RBX_RDLL_NCFG-1:0] rdll_cfg_shadow;
  wire [32*RBX_RDLL_NCFG-1:0] rdll_cfg_committed;
  wire rdll_cfg_pending;
  wire rdll_cfg_ack;
  wire [32*RBX_RDLL_NSTAT-1:0] rdll_stat_data;

  wire [32*RBX_RACQ_NCFG-1:0] racq_cfg_shadow;
  wire [32*RBX_RACQ_NCFG-1:0] racq_cfg_committed;
  wire racq_cfg_pending;
  wire racq_cfg_ack;
  wire [32*RBX_RACQ_NSTAT-1:0] racq_stat_data;

  wire [32*RBX_RGEN_NCFG-1:0] rgen_cfg_shadow;
  wire [32*RBX_RGEN_NCFG-1:0] rgen_cfg_committed;
  wire rgen_cfg_pending;
  wire rgen_cfg_ack;
  wire [32*RBX_RGEN_NSTAT-1:0] rgen_stat_data;

  wire [32*RBX_TCD_NCFG-1:0] tcd_cfg_shadow;
  wire [32*RBX_TCD_NCFG-1:0] tcd_cfg_committed;
  wire tcd_cfg_pending;
  wire tcd_cfg_ack;
  wire [32*RBX_TCD_NSTAT-1:0] tcd_stat_data;

  wire [32*RBX_MEAS_NCFG-1:0] meas_cfg_shadow;
  wire [32*RBX_MEAS_NCFG-1:0] meas_cfg_committed;
  wire meas_cfg_pending;
  wire meas_cfg_ack;
  wire [32*RBX_MEAS_NSTAT-1:0] meas_stat_data;
  wire meas_stat_rd;
  wire [4:0] meas_stat_rd_index;

  wire [32*RBX_DDC_NCFG-1:0] ddc1_cfg_shadow;
  wire [32*RBX_DDC_NCFG-1:0] ddc1_cfg_committed;
  wire ddc1_cfg_pending;
  wire ddc1_cfg_ack;
  wire [32*RBX_DDC_NSTAT-1:0] ddc1_stat_data;

  wire [32*RBX_AGC_NCFG-1:0] agc1_cfg_shadow;
  wire [32*RBX_AGC_NCFG-1:0] agc1_cfg_committed;
  wire agc1_cfg_pending;
  wire agc1_cfg_ack;
  wire [32*RBX_AGC_NSTAT-1:0] agc1_stat_data;

  wire [32*RBX_ACQ_NCFG-1:0] acq1_cfg_shadow;
  wire [32*RBX_ACQ_NCFG-1:0] acq1_cfg_committed;
  wire acq1_cfg_pending;
  wire acq1_cfg_ack;
  wire [32*RBX_ACQ_NSTAT-1:0] acq1_stat_data;

  wire [32*RBX_CPLL_NCFG-1:0] cpll1_cfg_shadow;
  wire [32*RBX_CPLL_NCFG-1:0] cpll1_cfg_committed;
  wire cpll1_cfg_pending;
  wire cpll1_cfg_ack;
  wire [32*RBX_CPLL_NSTAT-1:0] cpll1_stat_data;

  wire [32*RBX_TCD_NCFG-1:0] tcd1_cfg_shadow;
  wire [32*RBX_TCD_NCFG-1:0] tcd1_cfg_committed;
  wire tcd1_cfg_pending;
  wire tcd1_cfg_ack;
  wire [32*RBX_TCD_NSTAT-1:0] tcd1_stat_data;

  wire [32*RBX_REF_NCFG-1:0] ref_cfg_shadow;
  wire [32*RBX_REF_NCFG-1:0] ref_cfg_committed;
  wire ref_cfg_pending;
  wire ref_cfg_ack;
  wire [32*RBX_REF_NSTAT-1:0] ref_stat_data;

  // events
  wire ddc_evt_sat;
  wire agc_evt_fullscale;
  wire agc_evt_sat;
  wire acq_evt_done;
  wire acq_evt_fail;
  wire cpll_evt_lock;
  wire cpll_evt_loss;
  wire cpll_evt_timeout;
  wire cpll_evt_false_lock;
  wire cpll_evt_sat;
  wire rdll_evt_lock;
  wire rdll_evt_loss;
  wire rdll_evt_sat;
  wire racq_evt_done;
  wire racq_evt_fail;
  wire racq_evt_sat;
  wire tcd_evt_lock;
  wire tcd_evt_loss;
  wire tcd_evt_fifo_ovf;
  wire tcd_evt_sat;
  wire meas_evt_latch;
  wire meas_evt_overrun;
  wire ref_evt_change;
  wire [RBX_FLAG_N-1:0] evt;
  wire [RBX_FLAG_N-1:0] evt1;

  // The events come from registers that the core reset clears through their clear pins, so the
  // register file reads them through core_live. They are zero in reset.
  wire [RBX_FLAG_N-1:0] core_evt = evt & {RBX_FLAG_N{core_live}};
  wire [RBX_FLAG_N-1:0] core_evt1 = evt1 & {RBX_FLAG_N{core_live}};

  assign evt[RBX_FLAG_AGC_FULLSCALE] = agc_evt_fullscale;
  assign evt[RBX_FLAG_AGC_SAT] = agc_evt_sat;
  assign evt[RBX_FLAG_ACQ_DONE] = acq_evt_done;
  assign evt[RBX_FLAG_ACQ_FAIL] = acq_evt_fail;
  assign evt[RBX_FLAG_CPLL_LOCK] = cpll_evt_lock;
  assign evt[RBX_FLAG_CPLL_LOSS] = cpll_evt_loss;
  assign evt[RBX_FLAG_CPLL_TIMEOUT] = cpll_evt_timeout;
  assign evt[RBX_FLAG_CPLL_FALSE_LOCK] = cpll_evt_false_lock;
  assign evt[RBX_FLAG_CPLL_SAT] = cpll_evt_sat;
  assign evt[RBX_FLAG_DDC_SAT] = ddc_evt_sat;
  assign evt[RBX_FLAG_TCD_LOCK] = tcd_evt_lock;
  assign evt[RBX_FLAG_TCD_LOSS] = tcd_evt_loss;
  assign evt[RBX_FLAG_TCD_FIFO_OVF] = tcd_evt_fifo_ovf;
  assign evt[RBX_FLAG_TCD_SAT] = tcd_evt_sat;
  assign evt[RBX_FLAG_RACQ_DONE] = racq_evt_done;
  assign evt[RBX_FLAG_RACQ_FAIL] = racq_evt_fail;
  assign evt[RBX_FLAG_RACQ_SAT] = racq_evt_sat;
  assign evt[RBX_FLAG_RDLL_LOCK] = rdll_evt_lock;
  assign evt[RBX_FLAG_RDLL_LOSS] = rdll_evt_loss;
  assign evt[RBX_FLAG_RDLL_SAT] = rdll_evt_sat;
  assign evt[RBX_FLAG_MEAS_LATCH] = meas_evt_latch;
  assign evt[RBX_FLAG_MEAS_OVERRUN] = meas_evt_overrun;
  assign evt[RBX_FLAG_REF_CHANGE] = ref_evt_change;

  rbx_regs #(
      .BUILD   (BUILD),
      .CHANNELS(CHANNELS)
  ) u_regs (
      .clk                (clk),
      .apb_rst_n          (apb_rst_n),
      .apb_live           (apb_live),
      .core_live          (core_live),
      .chan_live          (chan_live),
      .paddr              (paddr),
      .psel               (psel),
      .penable            (penable),
      .pwrite             (pwrite),
      .pwdata             (pwdata),
      .pstrb              (pstrb),
      .pprot              (pprot),
      .prdata             (prdata),
      .pready             (pready),
      .pslverr            (pslverr),
      .irq                (irq),
      .evt                (core_evt),
      .ddc_cfg_shadow     (ddc_cfg_shadow),
      .ddc_cfg_committed  (ddc_cfg_committed),
      .ddc_cfg_pending    (ddc_cfg_pending),
      .ddc_cfg_ack        (ddc_cfg_ack),
      .ddc_stat_data      (ddc_stat_data),
      .agc_cfg_shadow     (agc_cfg_shadow),
      .agc_cfg_committed  (agc_cfg_committed),
      .agc_cfg_pending    (agc_cfg_pending),
      .agc_cfg_ack        (agc_cfg_ack),
      .agc_stat_data      (agc_stat_data),
      .acq_cfg_shadow     (acq_cfg_shadow),
      .acq_cfg_committed  (acq_cfg_committed),
      .acq_cfg_pending    (acq_cfg_pending),
      .acq_cfg_ack        (acq_cfg_ack),
      .acq_stat_data      (acq_stat_data),
      .cpll_cfg_shadow    (cpll_cfg_shadow),
      .cpll_cfg_committed (cpll_cfg_committed),
      .cpll_cfg_pending   (cpll_cfg_pending),
      .cpll_cfg_ack       (cpll_cfg_ack),
      .cpll_stat_data     (cpll_stat_data),
      .xnco_cfg_shadow    (xnco_cfg_shadow),
      .xnco_cfg_committed (xnco_cfg_committed),
      .xnco_cfg_pending   (xnco_cfg_pending),
      .xnco_cfg_ack       (xnco_cfg_ack),
      .xnco_stat_data     (xnco_stat_data),
      .dlmod_cfg_shadow   (dlmod_cfg_shadow),
      .dlmod_cfg_committed(dlmod_cfg_committed),
      .dlmod_cfg_pending  (dlmod_cfg_pending),
      .dlmod_cfg_ack      (dlmod_cfg_ack),
      .dlmod_stat_data    (dlmod_stat_data),
      .rdll_cfg_shadow    (rdll_cfg_shadow),
      .rdll_cfg_committed (rdll_cfg_committed),
      .rdll_cfg_pending   (rdll_cfg_pending),
      .rdll_cfg_ack       (rdll_cfg_ack),
      .rdll_stat_data     (rdll_stat_data),
      .racq_cfg_shadow    (racq_cfg_shadow),
      .racq_cfg_committed (racq_cfg_committed),
      .racq_cfg_pending   (racq_cfg_pending),
      .racq_cfg_ack       (racq_cfg_ack),
      .racq_stat_data     (racq_stat_data),
      .rgen_cfg_shadow    (rgen_cfg_shadow),
      .rgen_cfg_committed (rgen_cfg_committed),
      .rgen_cfg_pending   (rgen_cfg_pending),
      .rgen_cfg_ack       (rgen_cfg_ack),
      .rgen_stat_data     (rgen_stat_data),
      .tcd_cfg_shadow     (tcd_cfg_shadow),
      .tcd_cfg_committed  (tcd_cfg_committed),
      .tcd_cfg_pending    (tcd_cfg_pending),
      .tcd_cfg_ack        (tcd_cfg_ack),
      .tcd_stat_data      (tcd_stat_data),
      .meas_cfg_shadow    (meas_cfg_shadow),
      .meas_cfg_committed (meas_cfg_committed),
      .meas_cfg_pending   (meas_cfg_pending),
      .meas_cfg_ack       (meas_cfg_ack),
      .meas_stat_data     (meas_stat_data),
      .meas_stat_rd       (meas_stat_rd),
      .meas_stat_rd_index (meas_stat_rd_index),
      .ddc1_cfg_shadow    (ddc1_cfg_shadow),
      .ddc1_cfg_committed (ddc1_cfg_committed),
      .ddc1_cfg_pending   (ddc1_cfg_pending),
      .ddc1_cfg_ack       (ddc1_cfg_ack),
      .ddc1_stat_data     (ddc1_stat_data),
      .agc1_cfg_shadow    (agc1_cfg_shadow),
      .agc1_cfg_committed (agc1_cfg_committed),
      .agc1_cfg_pending   (agc1_cfg_pending),
      .agc1_cfg_ack       (agc1_cfg_ack),
      .agc1_stat_data     (agc1_stat_data),
      .acq1_cfg_shadow    (acq1_cfg_shadow),
      .acq1_cfg_committed (acq1_cfg_committed),
      .acq1_cfg_pending   (acq1_cfg_pending),
      .acq1_cfg_ack       (acq1_cfg_ack),
      .acq1_stat_data     (acq1_stat_data),
      .cpll1_cfg_shadow   (cpll1_cfg_shadow),
      .cpll1_cfg_committed(cpll1_cfg_committed),
      .cpll1_cfg_pending  (cpll1_cfg_pending),
      .cpll1_cfg_ack      (cpll1_cfg_ack),
      .cpll1_stat_data    (cpll1_stat_data),
      .tcd1_cfg_shadow    (tcd1_cfg_shadow),
      .tcd1_cfg_committed (tcd1_cfg_committed),
      .tcd1_cfg_pending   (tcd1_cfg_pending),
      .tcd1_cfg_ack       (tcd1_cfg_ack),
      .tcd1_stat_data     (tcd1_stat_data),
      .ref_cfg_shadow     (ref_cfg_shadow),
      .ref_cfg_committed  (ref_cfg_committed),
      .ref_cfg_pending    (ref_cfg_pending),
      .ref_cfg_ack        (ref_cfg_ack),
      .ref_stat_data      (ref_stat_data),
      .evt1               (core_evt1),
      .chan_reset         (chan_reset)
  );

  // 8 Msps strobe phase, shared by every channel
  wire [2:0] strobe_phase;

  rbx_strobe u_strobe (
      .clk         (clk),
      .rst_n       (core_rst_n),
      .strobe_phase(strobe_phase)
  );

  // active reference
  wire ref_sel;
  wire ref_change;

  // uplink channel 0
  wire [39:0] rx0_cpll_phase;
  wire [39:0] rx0_cpll_freq;
  wire [39:0] rx0_cpll_freq_next;
  wire        rx0_cpll_freq_new;
  wire        rx0_cpll_apply;
  wire        rx0_cpll_lock;
  wire        rx0_cpll_run;
  wire        rx0_wo_valid;
  wire [15:0] rx0_wo_i;
  wire [15:0] rx0_wo_q;
  wire        xnco_apply_hold;

  rbx_rx #(
      .DDC_NCFG  (RBX_DDC_NCFG),
      .DDC_NSTAT (RBX_DDC_NSTAT),
      .AGC_NCFG  (RBX_AGC_NCFG),
      .AGC_NSTAT (RBX_AGC_NSTAT),
      .ACQ_NCFG  (RBX_ACQ_NCFG),
      .ACQ_NSTAT (RBX_ACQ_NSTAT),
      .CPLL_NCFG (RBX_CPLL_NCFG),
      .CPLL_NSTAT(RBX_CPLL_NSTAT),
      .TCD_NCFG  (RBX_TCD_NCFG),
      .TCD_NSTAT (RBX_TCD_NSTAT)
  ) u_rx0 (
      .clk                (clk),
      .rst_n              (core_rst_n),
      .hold               (chan_reset[0]),
      .cfg_reload         (cfg_reload),
      .strobe_phase       (strobe_phase),
      .adc_data           (adc_data),
      .agc_gain           (agc_gain),
      .ddc_cfg_shadow     (ddc_cfg_shadow),
      .ddc_cfg_committed  (ddc_cfg_committed),
      .ddc_cfg_pending    (ddc_cfg_pending),
      .ddc_cfg_ack        (ddc_cfg_ack),
      .ddc_stat_data      (ddc_stat_data),
      .agc_cfg_shadow     (agc_cfg_shadow),
      .agc_cfg_committed  (agc_cfg_committed),
      .agc_cfg_pending    (agc_cfg_pending),
      .agc_cfg_ack        (agc_cfg_ack),
      .agc_stat_data      (agc_stat_data),
      .acq_cfg_shadow     (acq_cfg_shadow),
      .acq_cfg_committed  (acq_cfg_committed),
      .acq_cfg_pending    (acq_cfg_pending),
      .acq_cfg_ack        (acq_cfg_ack),
      .acq_stat_data      (acq_stat_data),
      .cpll_cfg_shadow    (cpll_cfg_shadow),
      .cpll_cfg_committed (cpll_cfg_committed),
      .cpll_cfg_pending   (cpll_cfg_pending),
      .cpll_cfg_ack       (cpll_cfg_ack),
      .cpll_stat_data     (cpll_stat_data),
      .tcd_cfg_shadow     (tcd_cfg_shadow),
      .tcd_cfg_committed  (tcd_cfg_committed),
      .tcd_cfg_pending    (tcd_cfg_pending),
      .tcd_cfg_ack        (tcd_cfg_ack),
      .tcd_stat_data      (tcd_stat_data),
      .ddc_evt_sat        (ddc_evt_sat),
      .agc_evt_fullscale  (agc_evt_fullscale),
      .agc_evt_sat        (agc_evt_sat),
      .acq_evt_done       (acq_evt_done),
      .acq_evt_fail       (acq_evt_fail),
      .cpll_evt_lock      (cpll_evt_lock),
      .cpll_evt_loss      (cpll_evt_loss),
      .cpll_evt_timeout   (cpll_evt_timeout),
      .cpll_evt_false_lock(cpll_evt_false_lock),
      .cpll_evt_sat       (cpll_evt_sat),
      .tcd_evt_lock       (tcd_evt_lock),
      .tcd_evt_loss       (tcd_evt_loss),
      .tcd_evt_fifo_ovf   (tcd_evt_fifo_ovf),
      .tcd_evt_sat        (tcd_evt_sat),
      .apply_hold         (xnco_apply_hold & ~ref_sel),
      .cpll_phase         (rx0_cpll_phase),
      .cpll_freq          (rx0_cpll_freq),
      .cpll_freq_next     (rx0_cpll_freq_next),
      .cpll_freq_new      (rx0_cpll_freq_new),
      .cpll_apply         (rx0_cpll_apply),
      .cpll_lock          (rx0_cpll_lock),
      .cpll_run           (rx0_cpll_run),
      .wo_valid           (rx0_wo_valid),
      .wo_i               (rx0_wo_i),
      .wo_q               (rx0_wo_q),
      .tc_tdata           (tc_tdata),
      .tc_tvalid          (tc_tvalid),
      .tc_tready          (tc_tready),
      .tc_bit             (tc_bit),
      .tc_clk             (tc_clk),
      .tc_lock            (tc_lock)
  );


  // uplink channel 1
  wire [39:0] rx1_cpll_phase;
  wire [39:0] rx1_cpll_freq;
  wire [39:0] rx1_cpll_freq_next;
  wire        rx1_cpll_freq_new;
  wire        rx1_cpll_apply;
  wire        rx1_cpll_lock;
  wire        rx1_cpll_run;
  wire        rx1_wo_valid;
  wire [15:0] rx1_wo_i;
  wire [15:0] rx1_wo_q;

  generate
    if (CHANNELS == 2) begin : g_rx1
      rbx_rx #(
          .DDC_NCFG  (RBX_DDC_NCFG),
          .DDC_NSTAT (RBX_DDC_NSTAT),
          .AGC_NCFG  (RBX_AGC_NCFG),
          .AGC_NSTAT (RBX_AGC_NSTAT),
          .ACQ_NCFG  (RBX_ACQ_NCFG),
          .ACQ_NSTAT (RBX_ACQ_NSTAT),
          .CPLL_NCFG (RBX_CPLL_NCFG),
          .CPLL_NSTAT(RBX_CPLL_NSTAT),
          .TCD_NCFG  (RBX_TCD_NCFG),
          .TCD_NSTAT (RBX_TCD_NSTAT)
      ) u_rx1 (
          .clk                (clk),
          .rst_n              (core_rst_n),
          .hold               (chan_reset[1]),
          .cfg_reload         (cfg_reload),
          .strobe_phase       (strobe_phase),
          .adc_data           (adc1_data),
          .agc_gain           (agc1_gain),
          .ddc_cfg_shadow     (ddc1_cfg_shadow),
          .ddc_cfg_committed  (ddc1_cfg_committed),
          .ddc_cfg_pending    (ddc1_cfg_pending),
          .ddc_cfg_ack        (ddc1_cfg_ack),
          .ddc_stat_data      (ddc1_stat_data),
          .agc_cfg_shadow     (agc1_cfg_shadow),
          .agc_cfg_committed  (agc1_cfg_committed),
          .agc_cfg_pending    (agc1_cfg_pending),
          .agc_cfg_ack        (agc1_cfg_ack),
          .agc_stat_data      (agc1_stat_data),
          .acq_cfg_shadow     (acq1_cfg_shadow),
          .acq_cfg_committed  (acq1_cfg_committed),
          .acq_cfg_pending    (acq1_cfg_pending),
          .acq_cfg_ack        (acq1_cfg_ack),
          .acq_stat_data      (acq1_stat_data),
          .cpll_cfg_shadow    (cpll1_cfg_shadow),
          .cpll_cfg_committed (cpll1_cfg_committed),
          .cpll_cfg_pending   (cpll1_cfg_pending),
          .cpll_cfg_ack       (cpll1_cfg_ack),
          .cpll_stat_data     (cpll1_stat_data),
          .tcd_cfg_shadow     (tcd1_cfg_shadow),
          .tcd_cfg_committed  (tcd1_cfg_committed),
          .tcd_cfg_pending    (tcd1_cfg_pending),
          .tcd_cfg_ack        (tcd1_cfg_ack),
          .tcd_stat_data      (tcd1_stat_data),
          .ddc_evt_sat        (evt1[RBX_FLAG_DDC_SAT]),
          .agc_evt_fullscale  (evt1[RBX_FLAG_AGC_FULLSCALE]),
          .agc_evt_sat        (evt1[RBX_FLAG_AGC_SAT]),
          .acq_evt_done       (evt1[RBX_FLAG_ACQ_DONE]),
          .acq_evt_fail       (evt1[RBX_FLAG_ACQ_FAIL]),
          .cpll_evt_lock      (evt1[RBX_FLAG_CPLL_LOCK]),
          .cpll_evt_loss      (evt1[RBX_FLAG_CPLL_LOSS]),
          .cpll_evt_timeout   (evt1[RBX_FLAG_CPLL_TIMEOUT]),
          .cpll_evt_false_lock(evt1[RBX_FLAG_CPLL_FALSE_LOCK]),
          .cpll_evt_sat       (evt1[RBX_FLAG_CPLL_SAT]),
          .tcd_evt_lock       (evt1[RBX_FLAG_TCD_LOCK]),
          .tcd_evt_loss       (evt1[RBX_FLAG_TCD_LOSS]),
          .tcd_evt_fifo_ovf   (evt1[RBX_FLAG_TCD_FIFO_OVF]),
          .tcd_evt_sat        (evt1[RBX_FLAG_TCD_SAT]),
          .apply_hold         (xnco_apply_hold & ref_sel),
          .cpll_phase         (rx1_cpll_phase),
          .cpll_freq          (rx1_cpll_freq),
          .cpll_freq_next     (rx1_cpll_freq_next),
          .cpll_freq_new      (rx1_cpll_freq_new),
          .cpll_apply         (rx1_cpll_apply),
          .cpll_lock          (rx1_cpll_lock),
          .cpll_run           (rx1_cpll_run),
          .wo_valid           (rx1_wo_valid),
          .wo_i               (rx1_wo_i),
          .wo_q               (rx1_wo_q),
          .tc_tdata           (tc1_tdata),
          .tc_tvalid          (tc1_tvalid),
          .tc_tready          (tc1_tready),
          .tc_bit             (tc1_bit),
          .tc_clk             (tc1_clk),
          .tc_lock            (tc1_lock)
      );
      assign evt1[RBX_FLAG_N-1:RBX_FLAG_TCD_SAT+1] = {(RBX_FLAG_N - RBX_FLAG_TCD_SAT - 1) {1'b0}};

      rbx_refsel #(
          .NCFG (RBX_REF_NCFG),
          .NSTAT(RBX_REF_NSTAT)
      ) u_refsel (
          .clk          (clk),
          .rst_n        (core_rst_n),
          .cfg_shadow   (ref_cfg_shadow),
          .cfg_committed(ref_cfg_committed),
          .cfg_reload   (cfg_reload),
          .cfg_pending  (ref_cfg_pending),
          .cfg_ack      (ref_cfg_ack),
          .stat_data    (ref_stat_data),
          .lock0        (rx0_cpll_lock),
          .lock1        (rx1_cpll_lock),
          .ref_sel      (ref_sel),
          .ref_change   (ref_change),
          .evt_change   (ref_evt_change)
      );
    end else begin : g_no_rx1
      assign agc1_gain = 8'd0;
      assign tc1_tdata = 8'd0;
      assign tc1_tvalid = 1'b0;
      assign tc1_bit = 1'b0;
      assign tc1_clk = 1'b0;
      assign tc1_lock = 1'b0;
      assign ddc1_cfg_ack = 1'b0;
      assign ddc1_stat_data = {32 * RBX_DDC_NSTAT{1'b0}};
      assign agc1_cfg_ack = 1'b0;
      assign agc1_stat_data = {32 * RBX_AGC_NSTAT{1'b0}};
      assign acq1_cfg_ack = 1'b0;
      assign acq1_stat_data = {32 * RBX_ACQ_NSTAT{1'b0}};
      assign cpll1_cfg_ack = 1'b0;
      assign cpll1_stat_data = {32 * RBX_CPLL_NSTAT{1'b0}};
      assign tcd1_cfg_ack = 1'b0;
      assign tcd1_stat_data = {32 * RBX_TCD_NSTAT{1'b0}};
      assign evt1 = {RBX_FLAG_N{1'b0}};
      assign rx1_cpll_phase = {RBX_NCO_W{1'b0}};
      assign rx1_cpll_freq = {RBX_NCO_W{1'b0}};
      assign rx1_cpll_freq_next = {RBX_NCO_W{1'b0}};
      assign rx1_cpll_freq_new = 1'b0;
      assign rx1_cpll_apply = 1'b0;
      assign rx1_cpll_lock = 1'b0;
      assign rx1_cpll_run = 1'b0;
      assign rx1_wo_valid = 1'b0;
      assign rx1_wo_i = {RBX_IQ_W{1'b0}};
      assign rx1_wo_q = {RBX_IQ_W{1'b0}};
      assign ref_cfg_ack = 1'b0;
      assign ref_stat_data = {32 * RBX_REF_NSTAT{1'b0}};
      assign ref_sel = 1'b0;
      assign ref_change = 1'b0;
      assign ref_evt_change = 1'b0;
    end
  endgenerate

  // The active reference's carrier and wipe-off stream. Both channels' streams carry their samples
  // on the same clocks, so a change of ref_sel moves every consumer to the new channel's next sample.
  wire [39:0] cpll_phase = ref_sel ? rx1_cpll_phase : rx0_cpll_phase;
  wire [39:0] cpll_freq = ref_sel ? rx1_cpll_freq : rx0_cpll_freq;
  wire [39:0] cpll_freq_next = ref_sel ? rx1_cpll_freq_next : rx0_cpll_freq_next;
  wire cpll_freq_new = ref_sel ? rx1_cpll_freq_new : rx0_cpll_freq_new;
  wire cpll_apply = ref_sel ? rx1_cpll_apply : rx0_cpll_apply;
  // In the decision clock of an automatic switch the old reference has just lost lock and the new
  // one holds it, so the ranging units see the lock of the reference of the next clock and never
  // a loss across the switch.
  wire cpll_lock = (ref_sel ^ ref_change) ? rx1_cpll_lock : rx0_cpll_lock;
  wire cpll_run = ref_sel ? rx1_cpll_run : rx0_cpll_run;

  // First clock of a channel reset of the active reference. The channel's reset flop takes the bit
  // a clock late, so the start is taken from a copy of the bit to fall in the channel's first held
  // clock.
  reg [1:0] chan_reset_q;
  reg [1:0] chan_held_q;

  always @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      chan_reset_q <= 2'b00;
      chan_held_q  <= 2'b00;
    end else begin
      chan_reset_q <= chan_reset;
      chan_held_q  <= chan_reset_q;
    end
  end

  wire [1:0] chan_reset_start = chan_reset_q & ~chan_held_q;
  wire ref_reset = ref_sel ? chan_reset_start[1] : chan_reset_start[0];
  wire wo_valid = ref_sel ? rx1_wo_valid : rx0_wo_valid;
  wire [15:0] wo_i = ref_sel ? rx1_wo_i : rx0_wo_i;
  wire [15:0] wo_q = ref_sel ? rx1_wo_q : rx0_wo_q;

  // ranging channel
  wire [11:0] rng_data;
  wire        rng_enable;
  wire [39:0] rdll_code_phase;
  wire [39:0] rdll_code_freq;
  wire        rdll_chip_end;
  wire        rdll_chip;
  wire        rdll_chip_next;
  wire [47:0] rdll_chip_count;
  wire [35:0] rdll_comp_phase;
  wire        rdll_code_lock;
  wire [47:0] rgen_chip_count;

  generate
    if (HAS_PN_RANGING != 0) begin : g_pn_ranging
      wire         racq_load;
      wire [ 35:0] racq_phase;
      wire         racq_done;
      wire         racq_ok;
      wire         rdll_fold_valid;
      wire [ 23:0] rdll_fold_q;
      wire [ 35:0] rdll_fold_phase;
      wire [ 41:0] rdll_comp_len;
      wire [383:0] rdll_comp_seq;
      wire [  2:0] rdll_rclk_sel;
      wire [  1:0] rdll_state;

      rbx_rdll u_rdll (
          .clk            (clk),
          .rst_n          (core_rst_n),
          .cfg_shadow     (rdll_cfg_shadow),
          .cfg_committed  (rdll_cfg_committed),
          .cfg_reload     (cfg_reload),
          .cfg_pending    (rdll_cfg_pending),
          .cfg_ack        (rdll_cfg_ack),
          .stat_data      (rdll_stat_data),
          .wo_valid       (wo_valid),
          .wo_i           (wo_i),
          .wo_q           (wo_q),
          .cpll_freq      (cpll_freq),
          .cpll_lock      (cpll_lock),
          .racq_load      (racq_load),
          .racq_phase     (racq_phase),
          .racq_done      (racq_done),
          .racq_ok        (racq_ok),
          .rdll_code_phase(rdll_code_phase),
          .rdll_code_freq (rdll_code_freq),
          .rdll_chip_end  (rdll_chip_end),
          .rdll_chip      (rdll_chip),
          .rdll_chip_next (rdll_chip_next),
          .rdll_comp_phase(rdll_comp_phase),
          .rdll_chip_count(rdll_chip_count),
          .rdll_fold_valid(rdll_fold_valid),
          .rdll_fold_q    (rdll_fold_q),
          .rdll_fold_phase(rdll_fold_phase),
          .rdll_comp_len  (rdll_comp_len),
          .rdll_comp_seq  (rdll_comp_seq),
          .rdll_rclk_sel  (rdll_rclk_sel),
          .rdll_code_lock (rdll_code_lock),
          .rdll_state     (rdll_state),
          .evt_lock       (rdll_evt_lock),
          .evt_loss       (rdll_evt_loss),
          .evt_sat        (rdll_evt_sat)
      );

      rbx_racq u_racq (
          .clk            (clk),
          .rst_n          (core_rst_n),
          .cfg_shadow     (racq_cfg_shadow),
          .cfg_committed  (racq_cfg_committed),
          .cfg_reload     (cfg_reload),
          .cfg_pending    (racq_cfg_pending),
          .cfg_ack        (racq_cfg_ack),
          .stat_data      (racq_stat_data),
          .rdll_fold_valid(rdll_fold_valid),
          .rdll_fold_q    (rdll_fold_q),
          .rdll_fold_phase(rdll_fold_phase),
          .rdll_state     (rdll_state),
          .rdll_chip_end  (rdll_chip_end),
          .rdll_comp_phase(rdll_comp_phase),
          .rdll_comp_len  (rdll_comp_len),
          .rdll_comp_seq  (rdll_comp_seq),
          .rdll_rclk_sel  (rdll_rclk_sel),
          .racq_load      (racq_load),
          .racq_phase     (racq_phase),
          .racq_done      (racq_done),
          .racq_ok        (racq_ok),
          .evt_done       (racq_evt_done),
          .evt_fail       (racq_evt_fail),
          .evt_sat        (racq_evt_sat)
      );

    end else begin : g_no_pn_ranging
      assign rdll_cfg_ack = 1'b0;
      assign rdll_stat_data = {32 * RBX_RDLL_NSTAT{1'b0}};
      assign racq_cfg_ack = 1'b0;
      assign racq_stat_data = {32 * RBX_RACQ_NSTAT{1'b0}};
      assign rdll_evt_lock = 1'b0;
      assign rdll_evt_loss = 1'b0;
      assign rdll_evt_sat = 1'b0;
      assign racq_evt_done = 1'b0;
      assign racq_evt_fail = 1'b0;
      assign racq_evt_sat = 1'b0;
      assign rdll_code_phase = {RBX_NCO_W{1'b0}};
      assign rdll_code_freq = {RBX_NCO_W{1'b0}};
      assign rdll_chip_end = 1'b0;
      assign rdll_chip = 1'b0;
      assign rdll_chip_next = 1'b0;
      assign rdll_chip_count = 48'd0;
      assign rdll_comp_phase = 36'd0;
      assign rdll_code_lock = 1'b0;
    end
  endgenerate

  // The transparent build has no code DLL, so its rbx_rgen sees idle DLL inputs.
  generate
    if (HAS_DOWNLINK != 0) begin : g_rgen
      rbx_rgen #(
          .BUILD(BUILD)
      ) u_rgen (
          .clk            (clk),
          .rst_n          (core_rst_n),
          .cfg_shadow     (rgen_cfg_shadow),
          .cfg_committed  (rgen_cfg_committed),
          .cfg_reload     (cfg_reload),
          .cfg_pending    (rgen_cfg_pending),
          .cfg_ack        (rgen_cfg_ack),
          .stat_data      (rgen_stat_data),
          .rdll_code_phase(rdll_code_phase),
          .rdll_code_freq (rdll_code_freq),
          .rdll_chip      (rdll_chip),
          .rdll_chip_next (rdll_chip_next),
          .rdll_chip_end  (rdll_chip_end),
          .rdll_code_lock (rdll_code_lock),
          .cpll_lock      (cpll_lock),
          .wo_valid       (wo_valid),
          .wo_i           (wo_i),
          .wo_q           (wo_q),
          .rng_data       (rng_data),
          .rng_enable     (rng_enable),
          .rgen_chip_count(rgen_chip_count)
      );
    end else begin : g_no_rgen
      assign rgen_cfg_ack = 1'b0;
      assign rgen_stat_data = {32 * RBX_RGEN_NSTAT{1'b0}};
      assign rng_data = {RBX_RNG_W{1'b0}};
      assign rng_enable = 1'b0;
      assign rgen_chip_count = 48'd0;
    end
  endgenerate

  // measurement latch
  wire [63:0] cpll_rate_words = {
    cpll_stat_data[32*RBX_CPLL_S_RATE_HI+:32], cpll_stat_data[32*RBX_CPLL_S_RATE_LO+:32]
  };
  wire [63:0] cpll1_rate_words = {
    cpll1_stat_data[32*RBX_CPLL_S_RATE_HI+:32], cpll1_stat_data[32*RBX_CPLL_S_RATE_LO+:32]
  };

  rbx_meas #(
      .BUILD(BUILD)
  ) u_meas (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .cfg_shadow     (meas_cfg_shadow),
      .cfg_committed  (meas_cfg_committed),
      .cfg_reload     (cfg_reload),
      .cfg_pending    (meas_cfg_pending),
      .cfg_ack        (meas_cfg_ack),
      .stat_data      (meas_stat_data),
      .stat_rd        (meas_stat_rd),
      .stat_rd_index  (meas_stat_rd_index),
      .pps_sync       (pps_sync),
      .cpll_phase     (rx0_cpll_phase),
      .cpll_freq      (rx0_cpll_freq),
      .cpll_rate      (cpll_rate_words),
      .cpll1_phase    (rx1_cpll_phase),
      .cpll1_freq     (rx1_cpll_freq),
      .cpll1_rate     (cpll1_rate_words),
      .ref_sel        (ref_sel),
      .rdll_comp_phase(rdll_comp_phase),
      .rdll_code_phase(rdll_code_phase),
      .rdll_chip_count(rdll_chip_count),
      .evt_latch      (meas_evt_latch),
      .evt_overrun    (meas_evt_overrun)
  );

  // downlink
  wire [39:0] xnco_phase;
  wire [11:0] xnco_rem;
  wire [11:0] xnco_m;
  wire [11:0] xnco_n;
  wire        xnco_exact;
  wire [13:0] dlmod_dac_data;
  wire        dlmod_tm_clk;

  generate
    if (HAS_DOWNLINK != 0) begin : g_downlink
      rbx_xnco u_xnco (
          .clk           (clk),
          .rst_n         (core_rst_n),
          .cfg_shadow    (xnco_cfg_shadow),
          .cfg_committed (xnco_cfg_committed),
          .cfg_reload    (cfg_reload),
          .cfg_pending   (xnco_cfg_pending),
          .cfg_ack       (xnco_cfg_ack),
          .stat_data     (xnco_stat_data),
          .cpll_freq_next(cpll_freq_next),
          .cpll_freq_new (cpll_freq_new),
          .cpll_apply    (cpll_apply),
          .ref_change    (ref_change),
          .ref_reset     (ref_reset),
          .ref_run       (cpll_run),
          .cpll_freq     (cpll_freq),
          .apply_hold    (xnco_apply_hold),
          .xnco_phase    (xnco_phase),
          .xnco_rem      (xnco_rem),
          .xnco_m        (xnco_m),
          .xnco_n        (xnco_n),
          .xnco_exact    (xnco_exact)
      );

      rbx_dlmod u_dlmod (
          .clk          (clk),
          .rst_n        (core_rst_n),
          .cfg_shadow   (dlmod_cfg_shadow),
          .cfg_committed(dlmod_cfg_committed),
          .cfg_reload   (cfg_reload),
          .cfg_pending  (dlmod_cfg_pending),
          .cfg_ack      (dlmod_cfg_ack),
          .stat_data    (dlmod_stat_data),
          .xnco_phase   (xnco_phase),
          .rng_data     (rng_data),
          .rng_enable   (rng_enable),
          .tm_data_sync (tm_data_sync),
          .dac_data     (dlmod_dac_data),
          .tm_clk       (dlmod_tm_clk)
      );
    end else begin : g_no_downlink
      assign xnco_cfg_ack = 1'b0;
      assign xnco_stat_data = {32 * RBX_XNCO_NSTAT{1'b0}};
      assign xnco_phase = {RBX_NCO_W{1'b0}};
      assign xnco_rem = {RBX_MN_W{1'b0}};
      assign xnco_m = {RBX_MN_W{1'b0}};
      assign xnco_n = {RBX_MN_W{1'b0}};
      assign xnco_exact = 1'b0;
      assign xnco_apply_hold = 1'b0;
      assign dlmod_cfg_ack = 1'b0;
      assign dlmod_stat_data = {32 * RBX_DLMOD_NSTAT{1'b0}};
      assign dlmod_dac_data = {RBX_DAC_W{1'b0}};
      assign dlmod_tm_clk = 1'b0;
    end
  endgenerate

  assign dac_data = dlmod_dac_data;
  assign tm_clk = dlmod_tm_clk;

  // verilator lint_off UNUSEDSIGNAL
  // The regenerated chip count goes to no unit in this block yet. The other signals are unused only in the
  // builds that leave out their consumers.
  wire unused_signals = &{1'b0, xnco_rem, xnco_m, xnco_n, xnco_exact,
                          rgen_chip_count, tm_data_sync, cpll_freq, cpll_freq_next, cpll_freq_new, cpll_apply, cpll_lock,
                          wo_valid, wo_i, wo_q, xnco_cfg_shadow, xnco_cfg_committed, xnco_cfg_pending, dlmod_cfg_shadow,
                          dlmod_cfg_committed, dlmod_cfg_pending, rdll_cfg_shadow, rdll_cfg_committed, rdll_cfg_pending,
                          racq_cfg_shadow, racq_cfg_committed, racq_cfg_pending, rgen_cfg_shadow, rgen_cfg_committed,
                          rgen_cfg_pending, xnco_phase, rng_data, rng_enable, rdll_code_phase, rdll_code_freq,
                          rdll_chip_end, rdll_chip, rdll_chip_next, rdll_code_lock, cpll_phase,
                          cpll_run, ref_change, ref_reset};

  // the second channel's inputs and register groups are left open in the one-channel build
  wire unused_channel1 = &{1'b0, adc1_data, tc1_tready, channels_must_be_1_or_2, ddc1_cfg_shadow,
                           ddc1_cfg_committed, ddc1_cfg_pending, agc1_cfg_shadow, agc1_cfg_committed,
                           agc1_cfg_pending, acq1_cfg_shadow, acq1_cfg_committed, acq1_cfg_pending,
                           cpll1_cfg_shadow, cpll1_cfg_committed, cpll1_cfg_pending, tcd1_cfg_shadow,
                           tcd1_cfg_committed, tcd1_cfg_pending, ref_cfg_shadow, ref_cfg_committed,
                           ref_cfg_pending, evt1};
  // verilator lint_on UNUSEDSIGNAL

endmodule
