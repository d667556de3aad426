// acq_lock_* and acq_reacquire: acquisition, hand-over to the carrier loop and relock
// acq_lock_* about 7.0e6 clocks, acq_reacquire about 8.5e6 (up to 1.0e7 when loss of lock
// is slow).

localparam longint unsigned ACQ_LOCK_WINDOW_CLOCKS = (64'd1 << 14) * 8;
localparam real ACQ_DOPPLER_TOL_HZ = 5.0;
localparam real ACQ_RATE_TOL = 0.1;
localparam real ACQ_POWER_TOL_DB = 0.5;
localparam longint unsigned ACQ_DRIFT_CLOCKS = 64_000;
localparam real ACQ_DRIFT_MAX = 0.005;

// the specification's readout time: 100 ms after the lock flag at the reset SETTLE
localparam longint unsigned ACQ_READOUT_CLOCKS = 6_400_000;

// On noise a window passes the lock test with probability 1/3, so loss can take a few windows.
localparam int ACQ_FADE_WINDOWS = 16;

// The search must land in the bin of the carrier, ramp and hand-over delay included.
task automatic acq_check_estimate(input real truth_hz, input real rate_hz_s, output int bin);
  acq_status_t s;
  real error_hz;
  real allowed_hz;
  real middle_hz;
  real expected;
  real power_db;
  acq_read_status(s);
  bin = s.peak_bin;
  middle_hz = truth_hz - rate_hz_s * $itor(ACQ_BLOCK_CLOCKS / 2 + ACQ_RESULT_CLOCKS) / FS_HZ;
  expected = acq_expected_power(ACQ_UPLINK_AMP, middle_hz, s.peak_bin);
  power_db = 10.0 * $log10($itor(s.peak_power) / expected);
  $display("peak power %0d, %.0f expected (%.2f dB)", s.peak_power, expected, power_db);
  check(power_db < ACQ_POWER_TOL_DB && -power_db < ACQ_POWER_TOL_DB, $sformatf(
        "peak power %.2f dB from the model", power_db));
  error_hz   = $itor(s.peak_bin) * ACQ_BIN_HZ - truth_hz;
  allowed_hz = 0.5 * ACQ_BIN_HZ + (rate_hz_s < 0.0 ? -rate_hz_s : rate_hz_s) * 2.0e-3;
  $display("acquisition: bin %0d (%.1f Hz), generator %.1f Hz, error %.1f Hz, peak/floor %.1f",
           s.peak_bin, $itor(s.peak_bin) * ACQ_BIN_HZ, truth_hz, error_hz, acq_peak_ratio(s));
  check(s.found && s.done, $sformatf("FOUND %0d DONE %0d after the search", s.found, s.done));
  check(s.blocks == 1, $sformatf("%0d blocks in a one-block search", s.blocks));
  check(error_hz < allowed_hz && -error_hz < allowed_hz, $sformatf(
        "estimate %.1f Hz off, allowed %.1f Hz", error_hz, allowed_hz));
  check(acq_passes(s, ACQ_THRESH_1BLOCK), "status words pass the detection rule");
endtask

// The lock detector alone cannot tell a slow beat from lock, so the NCO phase is also
// compared with the generator over 1 ms.
task automatic acq_check_phase_lock();
  real nco_start;
  real true_start;
  real drift;
  nco_start  = nco_unwrapped;
  true_start = carrier_phase;
  wait_clocks(ACQ_DRIFT_CLOCKS);
  drift = (carrier_phase - true_start) - (nco_unwrapped - nco_start);
  $display("carrier phase drift %.4f cycle over %0d clocks (NCO %.2f Hz from the generator)",
           drift, ACQ_DRIFT_CLOCKS, -drift * FS_HZ / $itor(ACQ_DRIFT_CLOCKS));
  check(drift < ACQ_DRIFT_MAX && -drift < ACQ_DRIFT_MAX, $sformatf(
        "carrier phase drift %.4f cycle in lock", drift));
endtask

task automatic acq_check_doppler(input real rate_hz_s);
  real rate_tol;
  real truth;
  real seen;
  real rate;
  rate_tol = ACQ_RATE_TOL * ((rate_hz_s > 1.0e3 || rate_hz_s < -1.0e3) ? rate_hz_s : 1.0e3);
  if (rate_tol < 0.0) rate_tol = -rate_tol;
  acq_check_phase_lock();
  generator_hz(truth);
  cpll_read_doppler(seen);
  cpll_read_rate(rate);
  $display("Doppler readout %.2f Hz (generator %.2f Hz), rate %.1f Hz/s (generator %.1f Hz/s)",
           seen, truth, rate, rate_hz_s);
  check(seen - truth < ACQ_DOPPLER_TOL_HZ && truth - seen < ACQ_DOPPLER_TOL_HZ, $sformatf(
        "Doppler readout %.2f Hz against %.2f Hz", seen, truth));
  check(rate - rate_hz_s < rate_tol && rate_hz_s - rate < rate_tol, $sformatf(
        "Doppler rate readout %.1f Hz/s against %.1f Hz/s", rate, rate_hz_s));
endtask

// uplink on, receiver up, wait for the search result and then for lock
task automatic acq_lock_up(input real offset_hz, input real rate_hz_s, input cpll_setup_t setup,
                           input bit retry, output longint unsigned lock_clocks);
  longint unsigned start;
  longint unsigned clocks;
  real truth;
  int bin;
  logic [31:0] flags;
  uplink_carrier(ACQ_UPLINK_AMP, offset_hz, rate_hz_s, ACQ_UPLINK_CN0);
  reg_write(RBX_SYS_IRQ_EN, 32'd1 << RBX_FLAG_ACQ_DONE);
  acq_receiver_up(setup, retry);
  start = cycle;

  // search result
  wait_irq(1'b1, ACQ_SEARCH_CLOCKS + 2000, "acquisition interrupt", clocks);
  generator_hz(truth);
  $display("acquisition done %0d clocks after the commit (one block and result: %0d)", clocks,
           ACQ_BLOCK_CLOCKS + ACQ_RESULT_CLOCKS);
  check(clocks >= ACQ_BLOCK_CLOCKS + ACQ_RESULT_CLOCKS - ACQ_STROBE_CLOCKS, $sformatf(
        "search ended after %0d clocks, shorter than one block", clocks));
  acq_check_estimate(truth, rate_hz_s, bin);
  read_flags(flags);
  check(flags[RBX_FLAG_ACQ_DONE] && !flags[RBX_FLAG_ACQ_FAIL], "ACQ_DONE set, ACQ_FAIL clear");

  // hand-over and lock
  reg_write(RBX_SYS_IRQ_EN, 32'd1 << RBX_FLAG_CPLL_LOCK);
  wait_lock(ACQ_TIMEOUT_CLOCKS, clocks);
  lock_clocks = cycle - start;
  $display("carrier lock %0d clocks after the search result, %0d after the commit", clocks,
           lock_clocks);
  wait_irq(1'b1, 4, "lock interrupt", clocks);
  read_flags(flags);
  check(flags[RBX_FLAG_CPLL_LOCK], "CPLL_LOCK set");
  check(!flags[RBX_FLAG_CPLL_TIMEOUT], "no pull-in timeout");
endtask

task automatic acq_check_quiet_flags(input string when);
  logic [31:0] flags;
  read_flags(flags);
  check(!flags[RBX_FLAG_ACQ_FAIL], $sformatf("no ACQ_FAIL %s", when));
  check(!flags[RBX_FLAG_CPLL_LOSS], $sformatf("no CPLL_LOSS %s", when));
  check(!flags[RBX_FLAG_CPLL_TIMEOUT], $sformatf("no CPLL_TIMEOUT %s", when));
  check(!flags[RBX_FLAG_CPLL_FALSE_LOCK], $sformatf("no CPLL_FALSE_LOCK %s", when));
  check(!flags[RBX_FLAG_CPLL_SAT] && !flags[RBX_FLAG_DDC_SAT], $sformatf(
        "no saturation flag %s", when));
endtask

task automatic test_acq_lock(input real offset_hz, input real rate_hz_s);
  longint unsigned lock_clocks;
  int state;
  bit track_set;
  int d;
  set_watchdog(1_200_000 + ACQ_READOUT_CLOCKS);
  start_up();
  acq_lock_up(offset_hz, rate_hz_s, acq_cpll_setup(), 1'b0, lock_clocks);

  // tracking set, then the readout
  for (int k = 0; k < ACQ_READOUT_CLOCKS / 32_000; k++) begin
    wait_clocks(32_000);
    check(carrier_locked(), "lock held on the tracking set");
    if (!carrier_locked()) break;
  end
  cpll_read_state(state, track_set, d);
  check(state == int'(RBX_CPLL_ST_LOCK) && track_set && d == 6, $sformatf(
        "state %0d, tracking set %0d, d %0d in lock", state, track_set, d));
  acq_check_doppler(rate_hz_s);
  acq_check_quiet_flags("in lock");
endtask

task automatic test_acq_reacquire();
  cpll_setup_t setup;
  longint unsigned lock_clocks;
  longint unsigned clocks;
  longint unsigned fade_start;
  longint unsigned fade_clocks;
  longint unsigned restore;
  logic [31:0] flags;
  logic [31:0] events;
  acq_status_t s;
  set_watchdog(3_600_000 + ACQ_READOUT_CLOCKS);
  start_up();
  setup = acq_cpll_setup();
  setup.loss_count = 2;
  acq_lock_up(-60.0e3, 10.0e3, setup, 1'b0, lock_clocks);
  wait_clocks(64_000);

  // interrupt on loss and lock only, flags clear
  reg_write(RBX_SYS_IRQ_EN, (32'd1 << RBX_FLAG_CPLL_LOSS) | (32'd1 << RBX_FLAG_CPLL_LOCK));
  clear_flags();
  wait_clocks(2);
  check(irq === 1'b0, "irq low after the flags are cleared");

  // fade until the loop reports loss of lock
  u_gen.set_enable(1'b0);
  fade_start = cycle;
  while (carrier_locked()) begin
    @(posedge clk);
    if (cycle - fade_start > ACQ_FADE_WINDOWS * ACQ_LOCK_WINDOW_CLOCKS)
      fail($sformatf("lock not lost after %0d lock windows of noise", ACQ_FADE_WINDOWS));
  end
  u_gen.set_enable(1'b1);
  restore = cycle;
  fade_clocks = cycle - fade_start;
  $display("lock lost %0d clocks into the fade (LOSS_CNT %0d windows of %0d clocks)", fade_clocks,
           setup.loss_count, ACQ_LOCK_WINDOW_CLOCKS);
  check(fade_clocks >= longint'(setup.loss_count - 1) * ACQ_LOCK_WINDOW_CLOCKS, $sformatf(
        "loss declared after %0d clocks of fade", fade_clocks));
  wait_irq(1'b1, 4, "loss interrupt", clocks);
  read_flags(flags);
  check(flags[RBX_FLAG_CPLL_LOSS] && !flags[RBX_FLAG_CPLL_LOCK], $sformatf(
        "FLAGS 0x%08h at loss: CPLL_LOSS only", flags));
  reg_write(RBX_SYS_FLAGS, 32'd1 << RBX_FLAG_CPLL_LOSS);
  wait_clocks(2);
  check(irq === 1'b0, "irq falls when CPLL_LOSS is cleared");

  // new search and relock
  wait_lock(ACQ_SEARCH_CLOCKS + ACQ_TIMEOUT_CLOCKS, clocks);
  $display("relock %0d clocks after the uplink came back", cycle - restore);
  wait_irq(1'b1, 4, "relock interrupt", clocks);
  read_flags(flags);
  check(flags[RBX_FLAG_ACQ_DONE] && flags[RBX_FLAG_CPLL_LOCK], $sformatf(
        "FLAGS 0x%08h after relock: ACQ_DONE and CPLL_LOCK", flags));
  acq_read_status(s);
  check(s.searches == 2 && s.found, $sformatf("%0d searches, FOUND %0d", s.searches, s.found));
  stat_read(RBX_BLK_CPLL, RBX_CPLL_S_EVENTS, events);
  check(events[7:0] == 8'd2 && events[15:8] == 8'd1, $sformatf(
        "event counts: %0d locks, %0d losses", events[7:0], events[15:8]));

  wait_clocks(ACQ_READOUT_CLOCKS);
  check(carrier_locked(), "lock held after the relock");
  acq_check_doppler(10.0e3);
  acq_check_quiet_flags("after the relock");
endtask

// acq_readout_snr20: hand-over about half a bin off under a 10 kHz/s ramp at 20 dB loop SNR
// (300 Hz), then ten readouts 2 ms apart from the specification's readout time. Each must hold
// the specification's 99.9 % bounds. About 8.1e6 clocks.

localparam real READOUT_BIN_FRACTION = 0.45;
localparam real READOUT_RATE_HZ_S = 10.0e3;
localparam real READOUT_DOPPLER_MAX_HZ = 14.3;
localparam real READOUT_RATE_MAX_HZ_S = 1.08e3;
localparam int READOUT_COUNT = 10;
localparam longint unsigned READOUT_SPACING_CLOCKS = 128_000;

task automatic test_acq_readout_snr20();
  cpll_setup_t setup;
  acq_status_t s;
  longint unsigned clocks;
  real cn0;
  real amp;
  real middle_hz;
  real truth;
  real seen;
  real rate;
  real error_hz;
  int bin;
  set_watchdog(1_200_000 + ACQ_READOUT_CLOCKS + READOUT_COUNT * READOUT_SPACING_CLOCKS);
  start_up();
  cn0 = u_ref.cn0_for_loop_snr(20.0, 300.0);
  amp = uplink_amp_for_cn0(cn0, 0.2);

  // the middle of the search block just under half a bin above bin 60
  middle_hz = (60.0 + READOUT_BIN_FRACTION) * ACQ_BIN_HZ;
  uplink_carrier(amp, middle_hz - READOUT_RATE_HZ_S * $itor(ACQ_BLOCK_CLOCKS / 2) / FS_HZ,
                 READOUT_RATE_HZ_S, cn0);
  $display("loop SNR 20 dB at 300 Hz: C/N0 %.2f dBHz, carrier %.5f of full scale", cn0, amp);
  reg_write(RBX_SYS_IRQ_EN, 32'd1 << RBX_FLAG_ACQ_DONE);
  setup = acq_cpll_setup();
  setup.amp_floor = amp_floor_for(amp);
  acq_receiver_up(setup, 1'b0);
  wait_irq(1'b1, ACQ_SEARCH_CLOCKS + 2000, "acquisition interrupt", clocks);
  generator_hz(truth);
  acq_read_status(s);
  bin = s.peak_bin;
  error_hz = $itor(bin) * ACQ_BIN_HZ - truth;
  $display("acquisition: bin %0d, generator %.1f Hz, hand-over %.1f Hz off", bin, truth, error_hz);
  check(s.found && (error_hz < -200.0 || error_hz > 200.0), $sformatf(
        "hand-over %.1f Hz off, more than 200 Hz wanted", error_hz));

  wait_lock(ACQ_TIMEOUT_CLOCKS, clocks);
  $display("carrier lock %0d clocks after the search result", clocks);
  for (int k = 0; k < ACQ_READOUT_CLOCKS / 32_000; k++) begin
    wait_clocks(32_000);
    check(carrier_locked(), "lock held through the hand-over");
    if (!carrier_locked()) break;
  end

  for (int k = 0; k < READOUT_COUNT; k++) begin
    generator_hz(truth);
    cpll_read_doppler(seen);
    cpll_read_rate(rate);
    $display("readout %0d: Doppler %.2f Hz off, rate %.0f Hz/s off", k, seen - truth,
             rate - READOUT_RATE_HZ_S);
    check(seen - truth < READOUT_DOPPLER_MAX_HZ && truth - seen < READOUT_DOPPLER_MAX_HZ,
          $sformatf("Doppler readout %.2f Hz against %.2f Hz", seen, truth));
    check(rate - READOUT_RATE_HZ_S < READOUT_RATE_MAX_HZ_S &&
          READOUT_RATE_HZ_S - rate < READOUT_RATE_MAX_HZ_S, $sformatf(
          "rate readout %.0f Hz/s", rate));
    wait_clocks(READOUT_SPACING_CLOCKS);
  end
  check(carrier_locked(), "lock held");
endtask
