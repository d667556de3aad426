// Uplink receive chain of one channel
//
// The ADC samples are down-converted, gain controlled and searched by the FFT, and the carrier loop
// locks onto the result. Its wipe-off stream feeds the telecommand demodulator here and the ranging
// units in rbx_top. The DDC's main chain takes its phase from the block's strobe count, not from
// this chain's reset, so every channel delivers its 8 Msps samples on the same clocks. The channel
// reset bit (hold) holds the units in reset, through a flop, while the register file and the other
// channel run, and the units load their committed copies in the first clock after it is released.
// The carrier and wipe-off outputs, the gain word and the events are masked with chan_held on the
// way out.
module rbx_rx #(
    parameter integer DDC_NCFG   = 2,
    parameter integer DDC_NSTAT  = 4,
    parameter integer AGC_NCFG   = 8,
    parameter integer AGC_NSTAT  = 5,
    parameter integer ACQ_NCFG   = 3,
    parameter integer ACQ_NSTAT  = 5,
    parameter integer CPLL_NCFG  = 24,
    parameter integer CPLL_NSTAT = 16,
    parameter integer TCD_NCFG   = 16,
    parameter integer TCD_NSTAT  = 12
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        hold,
    input  wire        cfg_reload,
    input  wire [ 2:0] strobe_phase,
    input  wire [13:0] adc_data,
    output wire [ 7:0] agc_gain,

    input  wire [ 32*DDC_NCFG-1:0] ddc_cfg_shadow,
    input  wire [ 32*DDC_NCFG-1:0] ddc_cfg_committed,
    input  wire                    ddc_cfg_pending,
    output wire                    ddc_cfg_ack,
    output wire [32*DDC_NSTAT-1:0] ddc_stat_data,

    input  wire [ 32*AGC_NCFG-1:0] agc_cfg_shadow,
    input  wire [ 32*AGC_NCFG-1:0] agc_cfg_committed,
    input  wire                    agc_cfg_pending,
    output wire                    agc_cfg_ack,
    output wire [32*AGC_NSTAT-1:0] agc_stat_data,

    input  wire [ 32*ACQ_NCFG-1:0] acq_cfg_shadow,
    input  wire [ 32*ACQ_NCFG-1:0] acq_cfg_committed,
    input  wire                    acq_cfg_pending,
    output wire                    acq_cfg_ack,
    output wire [32*ACQ_NSTAT-1:0] acq_stat_data,

    input  wire [ 32*CPLL_NCFG-1:0] cpll_cfg_shadow,
    input  wire [ 32*CPLL_NCFG-1:0] cpll_cfg_committed,
    input  wire                     cpll_cfg_pending,
    output wire                     cpll_cfg_ack,
    output wire [32*CPLL_NSTAT-1:0] cpll_stat_data,

    input  wire [ 32*TCD_NCFG-1:0] tcd_cfg_shadow,
    input  wire [ 32*TCD_NCFG-1:0] tcd_cfg_committed,
    input  wire                    tcd_cfg_pending,
    output wire                    tcd_cfg_ack,
    output wire [32*TCD_NSTAT-1:0] tcd_stat_data,

    output wire ddc_evt_sat,
    output wire agc_evt_fullscale,
    output wire agc_evt_sat,
    output wire acq_evt_done,
    output wire acq_evt_fail,
    output wire cpll_evt_lock,
    output wire cpll_evt_loss,
    output wire cpll_evt_timeout,
    output wire cpll_evt_false_lock,
    output wire cpll_evt_sat,
    output wire tcd_evt_lock,
    output wire tcd_evt_loss,
    output wire tcd_evt_fifo_ovf,
    output wire tcd_evt_sat,

    input  wire        apply_hold,
    output wire [39:0] cpll_phase,
    output wire [39:0] cpll_freq,
    output wire [39:0] cpll_freq_next,
    output wire        cpll_freq_new,
    output wire        cpll_apply,
    output wire        cpll_lock,
    output wire        cpll_run,
    output wire        wo_valid,
    output wire [15:0] wo_i,
    output wire [15:0] wo_q,

    output wire [7:0] tc_tdata,
    output wire       tc_tvalid,
    input  wire       tc_tready,
    output wire       tc_bit,
    output wire       tc_clk,
    output wire       tc_lock
);

  // channel reset
  wire chan_rst_n;
  wire chan_held;
  wire chan_reload;

  rbx_chan_rst u_chan_rst (
      .clk        (clk),
      .rst_n      (rst_n),
      .hold       (hold),
      .chan_rst_n (chan_rst_n),
      .chan_held  (chan_held),
      .chan_reload(chan_reload)
  );

  // The units load their committed copies in the first clock after the channel's own reset ends.
  // The block's reload still reaches a running channel, which is the release of the register-file
  // reset alone; after the core reset it comes while the channel is still held and is ignored.
  wire unit_reload = chan_reload | (cfg_reload & ~chan_held);

  // While held, each group takes a commit in the clock after its pending bit sets, so the channel
  // starts from it on release. The units' own acknowledges are low in reset.
  wire ddc_unit_ack;
  wire agc_unit_ack;
  wire acq_unit_ack;
  wire cpll_unit_ack;
  wire tcd_unit_ack;

  assign ddc_cfg_ack  = ddc_unit_ack | (chan_held & ddc_cfg_pending);
  assign agc_cfg_ack  = agc_unit_ack | (chan_held & agc_cfg_pending);
  assign acq_cfg_ack  = acq_unit_ack | (chan_held & acq_cfg_pending);
  assign cpll_cfg_ack = cpll_unit_ack | (chan_held & cpll_cfg_pending);
  assign tcd_cfg_ack  = tcd_unit_ack | (chan_held & tcd_cfg_pending);

  // Outputs of the units, before the mask. The units of the channel read them unmasked.
  wire [ 7:0] unit_agc_gain;
  wire [39:0] unit_cpll_phase;
  wire [39:0] unit_cpll_freq;
  wire [39:0] unit_cpll_freq_next;
  wire        unit_cpll_freq_new;
  wire        unit_cpll_apply;
  wire        unit_cpll_lock;
  wire        unit_cpll_run;
  wire        unit_wo_valid;
  wire [15:0] unit_wo_i;
  wire [15:0] unit_wo_q;
  wire        unit_ddc_evt_sat;
  wire        unit_agc_evt_fullscale;
  wire        unit_agc_evt_sat;
  wire        unit_acq_evt_done;
  wire        unit_acq_evt_fail;
  wire        unit_cpll_evt_lock;
  wire        unit_cpll_evt_loss;
  wire        unit_cpll_evt_timeout;
  wire        unit_cpll_evt_false_lock;
  wire        unit_cpll_evt_sat;
  wire        unit_tcd_evt_lock;
  wire        unit_tcd_evt_loss;
  wire        unit_tcd_evt_fifo_ovf;
  wire        unit_tcd_evt_sat;

  // The units' outputs change through the channel reset's clear pins, which are not timed, so
  // logic outside the channel reads them through chan_held. They are zero in reset.
  wire        chan_live = ~chan_held;

  assign agc_gain = unit_agc_gain & {8{chan_live}};
  assign cpll_phase = unit_cpll_phase & {40{chan_live}};
  assign cpll_freq = unit_cpll_freq & {40{chan_live}};
  assign cpll_freq_next = unit_cpll_freq_next & {40{chan_live}};
  assign cpll_freq_new = unit_cpll_freq_new & chan_live;
  assign cpll_apply = unit_cpll_apply & chan_live;
  assign cpll_lock = unit_cpll_lock & chan_live;
  assign cpll_run = unit_cpll_run & chan_live;
  assign wo_valid = unit_wo_valid & chan_live;
  assign wo_i = unit_wo_i & {16{chan_live}};
  assign wo_q = unit_wo_q & {16{chan_live}};

  assign {
    ddc_evt_sat,
    agc_evt_fullscale,
    agc_evt_sat,
    acq_evt_done,
    acq_evt_fail,
    cpll_evt_lock,
    cpll_evt_loss,
    cpll_evt_timeout,
    cpll_evt_false_lock,
    cpll_evt_sat,
    tcd_evt_lock,
    tcd_evt_loss,
    tcd_evt_fifo_ovf,
    tcd_evt_sat
  } = {
    unit_ddc_evt_sat,
    unit_agc_evt_fullscale,
    unit_agc_evt_sat,
    unit_acq_evt_done,
    unit_acq_evt_fail,
    unit_cpll_evt_lock,
    unit_cpll_evt_loss,
    unit_cpll_evt_timeout,
    unit_cpll_evt_false_lock,
    unit_cpll_evt_sat,
    unit_tcd_evt_lock,
    unit_tcd_evt_loss,
    unit_tcd_evt_fifo_ovf,
    unit_tcd_evt_sat
  } & {14{chan_live}};

  // front end
  wire        ddc_valid;
  wire [15:0] ddc_i;
  wire [15:0] ddc_q;
  wire        ddc_fullscale;
  wire        agc_valid;
  wire [15:0] agc_i;
  wire [15:0] agc_q;
  wire        acq_valid;
  wire [15:0] acq_i;
  wire [15:0] acq_q;

  rbx_ddc #(
      .NCFG (DDC_NCFG),
      .NSTAT(DDC_NSTAT)
  ) u_ddc (
      .clk          (clk),
      .rst_n        (chan_rst_n),
      .cfg_shadow   (ddc_cfg_shadow),
      .cfg_committed(ddc_cfg_committed),
      .cfg_reload   (unit_reload),
      .cfg_pending  (ddc_cfg_pending),
      .cfg_ack      (ddc_unit_ack),
      .stat_data    (ddc_stat_data),
      .strobe_phase (strobe_phase),
      .adc_data     (adc_data),
      .agc_valid    (agc_valid),
      .agc_i        (agc_i),
      .agc_q        (agc_q),
      .ddc_valid    (ddc_valid),
      .ddc_i        (ddc_i),
      .ddc_q        (ddc_q),
      .ddc_fullscale(ddc_fullscale),
      .acq_valid    (acq_valid),
      .acq_i        (acq_i),
      .acq_q        (acq_q),
      .evt_sat      (unit_ddc_evt_sat)
  );

  rbx_agc #(
      .NCFG (AGC_NCFG),
      .NSTAT(AGC_NSTAT)
  ) u_agc (
      .clk          (clk),
      .rst_n        (chan_rst_n),
      .cfg_shadow   (agc_cfg_shadow),
      .cfg_committed(agc_cfg_committed),
      .cfg_reload   (unit_reload),
      .cfg_pending  (agc_cfg_pending),
      .cfg_ack      (agc_unit_ack),
      .stat_data    (agc_stat_data),
      .ddc_valid    (ddc_valid),
      .ddc_i        (ddc_i),
      .ddc_q        (ddc_q),
      .ddc_fullscale(ddc_fullscale),
      .agc_valid    (agc_valid),
      .agc_i        (agc_i),
      .agc_q        (agc_q),
      .agc_gain     (unit_agc_gain),
      .evt_fullscale(unit_agc_evt_fullscale),
      .evt_sat      (unit_agc_evt_sat)
  );

  // acquisition and carrier loop
  wire        acq_start;
  wire        acq_done;
  wire        acq_found;
  wire [39:0] acq_freq;

  rbx_acq #(
      .NCFG (ACQ_NCFG),
      .NSTAT(ACQ_NSTAT)
  ) u_acq (
      .clk          (clk),
      .rst_n        (chan_rst_n),
      .cfg_shadow   (acq_cfg_shadow),
      .cfg_committed(acq_cfg_committed),
      .cfg_reload   (unit_reload),
      .cfg_pending  (acq_cfg_pending),
      .cfg_ack      (acq_unit_ack),
      .stat_data    (acq_stat_data),
      .acq_valid    (acq_valid),
      .acq_i        (acq_i),
      .acq_q        (acq_q),
      .acq_start    (acq_start),
      .acq_done     (acq_done),
      .acq_found    (acq_found),
      .acq_freq     (acq_freq),
      .evt_done     (unit_acq_evt_done),
      .evt_fail     (unit_acq_evt_fail)
  );

  rbx_cpll #(
      .NCFG (CPLL_NCFG),
      .NSTAT(CPLL_NSTAT)
  ) u_cpll (
      .clk           (clk),
      .rst_n         (chan_rst_n),
      .cfg_shadow    (cpll_cfg_shadow),
      .cfg_committed (cpll_cfg_committed),
      .cfg_reload    (unit_reload),
      .cfg_pending   (cpll_cfg_pending),
      .cfg_ack       (cpll_unit_ack),
      .stat_data     (cpll_stat_data),
      .agc_valid     (agc_valid),
      .agc_i         (agc_i),
      .agc_q         (agc_q),
      .acq_done      (acq_done),
      .acq_found     (acq_found),
      .acq_freq      (acq_freq),
      .acq_start     (acq_start),
      .apply_hold    (apply_hold),
      .cpll_phase    (unit_cpll_phase),
      .cpll_freq     (unit_cpll_freq),
      .cpll_freq_next(unit_cpll_freq_next),
      .cpll_freq_new (unit_cpll_freq_new),
      .cpll_apply    (unit_cpll_apply),
      .wo_valid      (unit_wo_valid),
      .wo_i          (unit_wo_i),
      .wo_q          (unit_wo_q),
      .cpll_lock     (unit_cpll_lock),
      .cpll_run      (unit_cpll_run),
      .evt_lock      (unit_cpll_evt_lock),
      .evt_loss      (unit_cpll_evt_loss),
      .evt_timeout   (unit_cpll_evt_timeout),
      .evt_false_lock(unit_cpll_evt_false_lock),
      .evt_sat       (unit_cpll_evt_sat)
  );

  // telecommand demodulator
  rbx_tcd #(
      .NCFG (TCD_NCFG),
      .NSTAT(TCD_NSTAT)
  ) u_tcd (
      .clk          (clk),
      .rst_n        (rst_n),
      .chan_rst_n   (chan_rst_n),
      .hold         (chan_held),
      .cfg_shadow   (tcd_cfg_shadow),
      .cfg_committed(tcd_cfg_committed),
      .cfg_reload   (unit_reload),
      .cfg_pending  (tcd_cfg_pending),
      .cfg_ack      (tcd_unit_ack),
      .stat_data    (tcd_stat_data),
      .wo_valid     (unit_wo_valid),
      .wo_q         (unit_wo_q),
      .cpll_freq    (unit_cpll_freq),
      .cpll_lock    (unit_cpll_lock),
      .tc_tdata     (tc_tdata),
      .tc_tvalid    (tc_tvalid),
      .tc_tready    (tc_tready),
      .tc_bit       (tc_bit),
      .tc_clk       (tc_clk),
      .tc_lock      (tc_lock),
      .evt_lock     (unit_tcd_evt_lock),
      .evt_loss     (unit_tcd_evt_loss),
      .evt_fifo_ovf (unit_tcd_evt_fifo_ovf),
      .evt_sat      (unit_tcd_evt_sat)
  );

endmodule
