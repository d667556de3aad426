// rbx_rx under the channel reset bit: the reset flop one clock behind the bit, reset state in the
// first held clock, commits taken while held, the channel's own reload in the first clock after its
// reset ends (after the core reset too), and cpll_run
module tb_rx_hold;

  // verilator lint_off UNUSEDPARAM
  `include "rbx_ddc_regs.vh"
  `include "rbx_agc_regs.vh"
  `include "rbx_acq_regs.vh"
  `include "rbx_cpll_regs.vh"
  `include "rbx_tcd_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam int NG = 5;
  localparam int CFG_W = 32 * (RBX_DDC_NCFG + RBX_AGC_NCFG + RBX_ACQ_NCFG + RBX_CPLL_NCFG + RBX_TCD_NCFG);
  localparam int STAT_W = 32 * (RBX_DDC_NSTAT + RBX_AGC_NSTAT + RBX_ACQ_NSTAT + RBX_CPLL_NSTAT + RBX_TCD_NSTAT);

  reg clk = 1'b0;
  always #5 clk = ~clk;

  reg rst_n = 1'b0;
  reg hold = 1'b0;
  reg cfg_reload = 1'b0;
  reg [2:0] strobe_phase = '0;
  reg [13:0] adc_data = '0;
  wire [7:0] agc_gain;

  // register file stand-ins, one per group
  reg [32*RBX_DDC_NCFG-1:0] ddc_shadow = RBX_DDC_CFG_RESET, ddc_committed = RBX_DDC_CFG_RESET;
  reg [32*RBX_AGC_NCFG-1:0] agc_shadow = RBX_AGC_CFG_RESET, agc_committed = RBX_AGC_CFG_RESET;
  reg [32*RBX_ACQ_NCFG-1:0] acq_shadow = RBX_ACQ_CFG_RESET, acq_committed = RBX_ACQ_CFG_RESET;
  reg [32*RBX_CPLL_NCFG-1:0] cpll_shadow = RBX_CPLL_CFG_RESET, cpll_committed = RBX_CPLL_CFG_RESET;
  reg [32*RBX_TCD_NCFG-1:0] tcd_shadow = RBX_TCD_CFG_RESET, tcd_committed = RBX_TCD_CFG_RESET;
  reg [NG-1:0] pending = '0;
  wire [NG-1:0] ack;
  wire [32*RBX_DDC_NSTAT-1:0] ddc_stat;
  wire [32*RBX_AGC_NSTAT-1:0] agc_stat;
  wire [32*RBX_ACQ_NSTAT-1:0] acq_stat;
  wire [32*RBX_CPLL_NSTAT-1:0] cpll_stat;
  wire [32*RBX_TCD_NSTAT-1:0] tcd_stat;
  wire [13:0] evt;

  wire [39:0] cpll_phase, cpll_freq, cpll_freq_next;
  wire cpll_freq_new, cpll_apply, cpll_lock, cpll_run, wo_valid;
  wire [15:0] wo_i, wo_q;
  wire [7:0] tc_tdata;
  wire tc_tvalid, tc_bit, tc_clk, tc_lock;

  rbx_rx dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .hold               (hold),
      .cfg_reload         (cfg_reload),
      .strobe_phase       (strobe_phase),
      .adc_data           (adc_data),
      .agc_gain           (agc_gain),
      .ddc_cfg_shadow     (ddc_shadow),
      .ddc_cfg_committed  (ddc_committed),
      .ddc_cfg_pending    (pending[0]),
      .ddc_cfg_ack        (ack[0]),
      .ddc_stat_data      (ddc_stat),
      .agc_cfg_shadow     (agc_shadow),
      .agc_cfg_committed  (agc_committed),
      .agc_cfg_pending    (pending[1]),
      .agc_cfg_ack        (ack[1]),
      .agc_stat_data      (agc_stat),
      .acq_cfg_shadow     (acq_shadow),
      .acq_cfg_committed  (acq_committed),
      .acq_cfg_pending    (pending[2]),
      .acq_cfg_ack        (ack[2]),
      .acq_stat_data      (acq_stat),
      .cpll_cfg_shadow    (cpll_shadow),
      .cpll_cfg_committed (cpll_committed),
      .cpll_cfg_pending   (pending[3]),
      .cpll_cfg_ack       (ack[3]),
      .cpll_stat_data     (cpll_stat),
      .tcd_cfg_shadow     (tcd_shadow),
      .tcd_cfg_committed  (tcd_committed),
      .tcd_cfg_pending    (pending[4]),
      .tcd_cfg_ack        (ack[4]),
      .tcd_stat_data      (tcd_stat),
      .ddc_evt_sat        (evt[0]),
      .agc_evt_fullscale  (evt[1]),
      .agc_evt_sat        (evt[2]),
      .acq_evt_done       (evt[3]),
      .acq_evt_fail       (evt[4]),
      .cpll_evt_lock      (evt[5]),
      .cpll_evt_loss      (evt[6]),
      .cpll_evt_timeout   (evt[7]),
      .cpll_evt_false_lock(evt[8]),
      .cpll_evt_sat       (evt[9]),
      .tcd_evt_lock       (evt[10]),
      .tcd_evt_loss       (evt[11]),
      .tcd_evt_fifo_ovf   (evt[12]),
      .tcd_evt_sat        (evt[13]),
      .apply_hold         (1'b0),
      .cpll_phase         (cpll_phase),
      .cpll_freq          (cpll_freq),
      .cpll_freq_next     (cpll_freq_next),
      .cpll_freq_new      (cpll_freq_new),
      .cpll_apply         (cpll_apply),
      .cpll_lock          (cpll_lock),
      .cpll_run           (cpll_run),
      .wo_valid           (wo_valid),
      .wo_i               (wo_i),
      .wo_q               (wo_q),
      .tc_tdata           (tc_tdata),
      .tc_tvalid          (tc_tvalid),
      .tc_tready          (1'b1),
      .tc_bit             (tc_bit),
      .tc_clk             (tc_clk),
      .tc_lock            (tc_lock)
  );

  wire [STAT_W-1:0] stat_all = {tcd_stat, cpll_stat, acq_stat, agc_stat, ddc_stat};
  wire [CFG_W-1:0] committed_all = {tcd_committed, cpll_committed, acq_committed, agc_committed, ddc_committed};
  wire [CFG_W-1:0] active_all = {
    dut.u_tcd.u_cfg.cfg_active_q,
    dut.u_cpll.u_cfg.cfg_active_q,
    dut.u_acq.u_cfg.cfg_active_q,
    dut.u_agc.u_cfg.cfg_active_q,
    dut.u_ddc.u_cfg.cfg_active_q
  };

  int errors = 0;
  task automatic fail(input string what);
    errors++;
    if (errors < 20) $display("%0t: %s", $time, what);
  endtask

  // strobe count and ADC noise
  always @(posedge clk) begin
    strobe_phase <= rst_n ? strobe_phase + 3'd1 : 3'd0;
    adc_data <= 14'($urandom_range(255, 0)) - 14'd128;
  end

  // commit handshake as the register file does it; an acknowledge needs a pending bit
  always @(posedge clk) begin
    if (rst_n && (ack & ~pending) != 0) fail($sformatf("acknowledge %b without pending %b", ack, pending));
    if (ack[0] && pending[0]) ddc_committed <= ddc_shadow;
    if (ack[1] && pending[1]) agc_committed <= agc_shadow;
    if (ack[2] && pending[2]) acq_committed <= acq_shadow;
    if (ack[3] && pending[3]) cpll_committed <= cpll_shadow;
    if (ack[4] && pending[4]) tcd_committed <= tcd_shadow;
    for (int g = 0; g < NG; g++) if (ack[g] && pending[g]) pending[g] <= 1'b0;
  end

  // cpll_run as defined: the sequencer in PULL_IN or LOCK
  always @(negedge clk) begin
    if (rst_n && cpll_run !== (dut.u_cpll.u_seq.seq_state_q == RBX_CPLL_ST_PULL_IN ||
                              dut.u_cpll.u_seq.seq_state_q == RBX_CPLL_ST_LOCK))
      fail("cpll_run differs from the sequencer state");
  end

  task automatic wait_run(input int limit, input string what);
    int n;
    n = 0;
    while (!cpll_run && n < limit) begin
      @(negedge clk);
      n++;
    end
    if (!cpll_run) fail($sformatf("cpll_run low %0d clocks after %s", limit, what));
    else $display("cpll_run high %0d clocks after %s", n, what);
  endtask

  logic [STAT_W-1:0] stat_reset;
  logic [7:0] gain_reset;
  int acks;

  initial begin
    // committed copies with the carrier PLL enabled on its preset
    cpll_committed[32*RBX_CPLL_W_CTRL+:32] = 32'h3;
    cpll_committed[32*RBX_CPLL_W_PRESET_LO+:32] = 32'h1000_0000;
    cpll_shadow = cpll_committed;
    tcd_committed[0] = 1'b1;
    tcd_shadow = tcd_committed;
    repeat (4) @(negedge clk);
    stat_reset = stat_all;
    gain_reset = agc_gain;

    // Core reset ends with the block's reload, as the reset controller gives it. The channel flop
    // releases a clock later and the units load in the clock after that, not on the block's reload.
    @(posedge clk);
    rst_n <= 1'b1;
    cfg_reload <= 1'b1;
    @(negedge clk);
    if (dut.chan_rst_n) fail("channel reset released with the core reset");
    @(posedge clk);
    cfg_reload <= 1'b0;
    @(negedge clk);
    if (!dut.chan_rst_n || !dut.unit_reload) fail("no channel reload in the clock after the core reset");
    if (active_all === committed_all) fail("committed copies loaded before the channel reset ended");
    @(negedge clk);
    if (dut.unit_reload) fail("reload longer than one clock");
    if (active_all !== committed_all) fail("committed copies not loaded after the core reset");
    wait_run(2000, "the core reset");
    repeat (3000) @(negedge clk);

    // hold: the flop takes the bit on the next edge, and the reset state shows from that clock
    @(posedge clk);
    hold <= 1'b1;
    @(negedge clk);
    if (!dut.chan_rst_n || !cpll_run) fail("channel reset in the clock the bit was set");
    @(negedge clk);
    if (cpll_run || cpll_lock || tc_lock || wo_valid || tc_tvalid || tc_bit || tc_clk)
      fail("outputs not in reset in the first held clock");
    if (agc_gain !== gain_reset) fail("gain word not at its reset value in the first held clock");
    if (stat_all !== stat_reset) fail("status words not at their reset values in the first held clock");
    if (evt !== '0) fail("event in the first held clock");
    if (dut.u_cpll.u_seq.seq_state_q !== RBX_CPLL_ST_IDLE) fail("carrier sequencer not idle");

    // commits while held: each group acknowledges in the clock after its pending bit sets
    repeat (50) @(negedge clk);
    ddc_shadow = ~RBX_DDC_CFG_RESET;
    agc_shadow[32*7+:32] = 32'h1234_5678;
    acq_shadow[31:0] = 32'h5;
    cpll_shadow[32*RBX_CPLL_W_PRESET_LO+:32] = 32'h2000_0000;
    tcd_shadow[32*3+:32] = 32'h0ABC_DEF0;
    @(posedge clk);
    pending <= '1;
    @(negedge clk);
    if (ack !== '1) fail($sformatf("acknowledges %b in the clock after the pending bits set", ack));
    @(negedge clk);
    if (pending !== '0) fail("pending bits left after the acknowledge");
    if (committed_all !== {tcd_shadow, cpll_shadow, acq_shadow, agc_shadow, ddc_shadow})
      fail("committed copies not taken while held");
    if (active_all === committed_all) fail("active copies moved while held");
    acks = 0;
    repeat (2000) begin
      @(negedge clk);
      if (ack !== '0) acks++;
      if (stat_all !== stat_reset || agc_gain !== gain_reset || evt !== '0 || cpll_run)
        fail("channel left reset while held");
    end
    if (acks != 0) fail("acknowledge while held with nothing pending");

    // release: the flop ends the reset a clock after the bit, then the reload, then the units on the
    // committed copies
    @(posedge clk);
    hold <= 1'b0;
    @(negedge clk);
    if (dut.chan_rst_n || dut.unit_reload) fail("channel reset ended in the clock the bit was cleared");
    @(negedge clk);
    if (!dut.unit_reload || !dut.chan_rst_n) fail("no reload in the first clock out of the hold");
    if (ack !== '0) fail("acknowledge in the reload clock");
    @(negedge clk);
    if (dut.unit_reload) fail("reload longer than one clock");
    if (active_all !== committed_all) fail("committed copies not loaded on the release");
    wait_run(2000, "the release");

    // a second hold with the core reset arriving under it: the core reset wins, the hold bit
    // keeps the channel held until it is cleared
    @(posedge clk);
    hold <= 1'b1;
    repeat (10) @(posedge clk);
    rst_n <= 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    cfg_reload <= 1'b1;
    @(posedge clk);
    cfg_reload <= 1'b0;
    repeat (100) @(negedge clk);
    if (cpll_run || stat_all !== stat_reset) fail("channel left reset with hold set after the core reset");
    if (dut.unit_reload || dut.chan_rst_n) fail("channel reset ended or reloaded under the bit after the core reset");
    @(posedge clk);
    hold <= 1'b0;
    @(negedge clk);
    @(negedge clk);
    if (!dut.unit_reload) fail("no reload on the release after the core reset");
    wait_run(2000, "the release after the core reset");

    // core reset alone while running: the channel restarts on its own reload and runs again
    repeat (500) @(negedge clk);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    cfg_reload <= 1'b1;
    @(posedge clk);
    cfg_reload <= 1'b0;
    @(negedge clk);
    if (!dut.unit_reload || !dut.chan_rst_n) fail("no channel reload a clock after the core reset alone");
    @(negedge clk);
    if (active_all !== committed_all) fail("committed copies not loaded after the core reset alone");
    wait_run(2000, "the core reset alone");

    if (errors == 0) $display("TEST PASSED: rx_hold");
    else $display("TEST FAILED: rx_hold: %0d checks failed", errors);
    $finish;
  end

endmodule
