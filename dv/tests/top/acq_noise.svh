// acq_noise_top: searches on noise alone, with and without auto-retry
// About 9.2e5 clocks.

localparam int ACQ_NOISE_SEARCHES = 3;
localparam longint unsigned ACQ_RETRY_SLACK = 300;

task automatic test_acq_noise_top();
  cpll_setup_t setup;
  acq_status_t s;
  longint unsigned clocks;
  longint unsigned last_fail;
  longint unsigned interval;
  logic [31:0] flags;
  int state;
  bit track_set;
  int d;
  set_watchdog(1_400_000);
  start_up();

  // noise at the density of a strong uplink, carrier off
  uplink_carrier(ACQ_UPLINK_AMP, 20.0e3, 0.0, ACQ_UPLINK_CN0);
  u_gen.set_enable(1'b0);
  reg_write(RBX_SYS_IRQ_EN, 32'd1 << RBX_FLAG_ACQ_FAIL);
  ddc_enable();
  acq_write(1'b0, 1'b1, 1, ACQ_THRESH_NOISE);
  setup = acq_cpll_setup();
  setup.timeout = 0;
  cpll_write_acq(setup);
  commit((1 << RBX_GRP_DDC) | (1 << RBX_GRP_ACQ) | (1 << RBX_GRP_CPLL), 2000);

  // every search fails, and auto-retry starts the next one at once
  last_fail = 0;
  for (int k = 0; k < ACQ_NOISE_SEARCHES; k++) begin
    wait_irq(1'b1, ACQ_SEARCH_CLOCKS + 4000, "ACQ_FAIL interrupt", clocks);
    if (k > 0) begin
      interval = cycle - last_fail;
      $display("search %0d failed %0d clocks after the one before (%0d expected)", k + 1, interval,
               ACQ_BLOCK_CLOCKS + ACQ_RESULT_CLOCKS);
      check(
          interval + ACQ_RETRY_SLACK > ACQ_BLOCK_CLOCKS + ACQ_RESULT_CLOCKS &&
            interval < ACQ_BLOCK_CLOCKS + ACQ_RESULT_CLOCKS + ACQ_RETRY_SLACK,
          $sformatf("retry interval %0d clocks", interval));
    end
    last_fail = cycle;
    acq_read_status(s);
    read_flags(flags);
    $display("search %0d: bin %0d, peak/floor %.2f, threshold %.2f", s.searches, s.peak_bin,
             acq_peak_ratio(s), ACQ_THRESH_NOISE);
    check(!s.found && s.done, $sformatf("FOUND %0d DONE %0d on noise", s.found, s.done));
    check(!acq_passes(s, ACQ_THRESH_NOISE), "status words fail the detection rule");
    check(flags[RBX_FLAG_ACQ_FAIL] && !flags[RBX_FLAG_ACQ_DONE], $sformatf(
          "FLAGS 0x%08h: ACQ_FAIL without ACQ_DONE", flags));
    check(s.searches == k + 1, $sformatf("%0d searches counted, %0d seen", s.searches, k + 1));
    check(!carrier_locked(), "no carrier lock on noise");
    reg_write(RBX_SYS_FLAGS, 32'd1 << RBX_FLAG_ACQ_FAIL);
    wait_clocks(2);
    check(irq === 1'b0, "irq falls when ACQ_FAIL is cleared");
  end
  cpll_read_state(state, track_set, d);
  check(state == int'(RBX_CPLL_ST_WAIT_ACQ), $sformatf(
        "carrier sequencer state %0d while searching", state));

  // without auto-retry the search that is running is the last one
  acq_write(1'b0, 1'b0, 1, ACQ_THRESH_NOISE);
  commit(1 << RBX_GRP_ACQ, ACQ_SEARCH_CLOCKS + 2000);
  last_fail = cycle;
  wait_clocks(2 * ACQ_SEARCH_CLOCKS);
  acq_read_status(s);
  read_flags(flags);
  $display("%0d searches in all, state %0d, %0d clocks after RETRY was cleared", s.searches,
           s.state, cycle - last_fail);
  check(s.searches == ACQ_NOISE_SEARCHES + 1, $sformatf(
        "%0d searches after RETRY was cleared, expected %0d", s.searches, ACQ_NOISE_SEARCHES + 1));
  check(s.state == int'(RBX_ACQ_ST_IDLE), $sformatf(
        "search state %0d after the last search", s.state));
  check(flags[RBX_FLAG_ACQ_FAIL] && !flags[RBX_FLAG_ACQ_DONE], $sformatf(
        "FLAGS 0x%08h after the last search", flags));
  check(irq === 1'b1, "irq high for the last ACQ_FAIL");
endtask
