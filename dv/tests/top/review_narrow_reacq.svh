// review_narrow_reacq: 10 Hz tracking loop under a 10 kHz/s ramp, a fade, re-acquisition half a
// bin off, and the steps down to the 10 Hz set twice. About 1.5e8 clocks, so it runs outside CI.

localparam real NARROW_START_HZ = 40.0e3;
localparam real NARROW_RATE_HZ_S = 10.0e3;
localparam real NARROW_BIN_FRACTION = 0.45;
localparam longint unsigned NARROW_POLL_CLOCKS = 400;
// the specification's time from the lock flag to a 10 Hz set from a 1 kHz pull-in set, with margin
localparam longint unsigned NARROW_TRACK_CLOCKS = 72_000_000;
localparam longint unsigned NARROW_TRACK_POLL_CLOCKS = 20_000;

task automatic test_review_narrow_reacq();
  cpll_setup_t setup;
  longint unsigned lock_clocks;
  longint unsigned start;
  longint unsigned restore;
  longint unsigned relock;
  logic [31:0] flags;
  acq_status_t s;
  int state;
  bit track_set;
  int d;
  real now_hz;
  real target_hz;
  real truth_at_done;
  bit done_seen;
  bit pull_in_seen;
  bit pull_in_wide;
  int searches_before;
  set_watchdog(2_600_000 + 2 * NARROW_TRACK_CLOCKS);
  start_up();

  // wide set 1 kHz at d = 3, tracking set 10 Hz at d = 10
  setup = acq_cpll_setup();
  setup.track_bl_hz = 10.0;
  setup.track_d = 10;
  setup.loss_count = 2;
  acq_lock_up(NARROW_START_HZ, NARROW_RATE_HZ_S, setup, 1'b0, lock_clocks);

  // settle on the narrow set
  start = cycle;
  do begin
    wait_clocks(NARROW_TRACK_POLL_CLOCKS);
    cpll_read_state(state, track_set, d);
    if (cycle - start > NARROW_TRACK_CLOCKS || !carrier_locked()) break;
  end while (!(track_set && d == 10));
  $display("10 Hz set reached %0d clocks after lock", cycle - start);
  check(track_set && d == 10, $sformatf("tracking set %0d, d %0d after lock", track_set, d));
  wait_clocks(256_000);
  acq_check_phase_lock();
  check(carrier_locked(), "lock held on the 10 Hz set up to the fade");

  // fade until loss of lock (one lock window when the lock has already gone)
  acq_read_status(s);
  searches_before = s.searches;
  reg_write(RBX_SYS_IRQ_EN,
            (32'd1 << RBX_FLAG_CPLL_LOSS) | (32'd1 << RBX_FLAG_CPLL_LOCK) |
            (32'd1 << RBX_FLAG_CPLL_TIMEOUT));
  clear_flags();
  u_gen.set_enable(1'b0);
  start = cycle;
  if (carrier_locked()) begin
    while (carrier_locked()) begin
      @(posedge clk);
      if (cycle - start > ACQ_FADE_WINDOWS * ACQ_LOCK_WINDOW_CLOCKS)
        fail("lock not lost in the fade");
    end
  end else begin
    wait_clocks(ACQ_LOCK_WINDOW_CLOCKS);
  end
  $display("fade of %0d clocks", cycle - start);

  // The carrier comes back where the middle of the next search block sits just under half a
  // bin above a bin centre, so the estimate is nearly 244 Hz low.
  generator_hz(now_hz);
  target_hz = ($floor(now_hz / ACQ_BIN_HZ) + NARROW_BIN_FRACTION) * ACQ_BIN_HZ;
  u_gen.set_carrier(ACQ_UPLINK_AMP, target_hz - NARROW_RATE_HZ_S * $itor(ACQ_BLOCK_CLOCKS / 2
                    ) / FS_HZ, NARROW_RATE_HZ_S);
  u_gen.set_enable(1'b1);
  restore = cycle;
  $display("uplink back at %.1f Hz, %.1f Hz expected in the middle of the search",
           target_hz - NARROW_RATE_HZ_S * $itor(ACQ_BLOCK_CLOCKS / 2) / FS_HZ, target_hz);

  // follow the sequencer through search, pull-in and lock
  done_seen = 1'b0;
  pull_in_seen = 1'b0;
  pull_in_wide = 1'b1;
  truth_at_done = 0.0;
  while (!carrier_locked()) begin
    wait_clocks(NARROW_POLL_CLOCKS);
    if (!done_seen) begin
      read_flags(flags);
      if (flags[RBX_FLAG_ACQ_DONE] || flags[RBX_FLAG_ACQ_FAIL]) begin
        done_seen = 1'b1;
        generator_hz(truth_at_done);
      end
    end
    cpll_read_state(state, track_set, d);
    if (state == int'(RBX_CPLL_ST_PULL_IN)) begin
      pull_in_seen = 1'b1;
      if (track_set || d != setup.wide_d) pull_in_wide = 1'b0;
    end
    if (cycle - restore > ACQ_SEARCH_CLOCKS + ACQ_TIMEOUT_CLOCKS + 20_000) break;
  end
  relock = cycle - restore;
  $display("relock %0d clocks after the uplink came back (limit %0d)", relock,
           ACQ_SEARCH_CLOCKS + ACQ_TIMEOUT_CLOCKS);
  check(carrier_locked() && relock <= ACQ_SEARCH_CLOCKS + ACQ_TIMEOUT_CLOCKS, $sformatf(
        "relock after %0d clocks", relock));
  check(pull_in_seen, "pull-in state seen");
  check(pull_in_wide, "pull-in ran on the wide set");

  // the estimate really was nearly half a bin off
  acq_read_status(s);
  $display("re-acquisition: bin %0d (%.1f Hz), generator %.1f Hz at the result, %.1f Hz off",
           s.peak_bin, $itor(s.peak_bin) * ACQ_BIN_HZ, truth_at_done, $itor(s.peak_bin)
           * ACQ_BIN_HZ - truth_at_done);
  check(s.found && done_seen, "re-acquisition found the carrier");
  check(s.searches == searches_before + 1, $sformatf(
        "%0d searches since the fade, one expected", s.searches - searches_before));
  check($itor(s.peak_bin) * ACQ_BIN_HZ - truth_at_done < -200.0 || $itor(s.peak_bin
        ) * ACQ_BIN_HZ - truth_at_done > 200.0,
        "hand-over more than 200 Hz off, as the case requires");
  read_flags(flags);
  check(flags[RBX_FLAG_CPLL_LOSS] && flags[RBX_FLAG_CPLL_LOCK] && !flags[RBX_FLAG_CPLL_TIMEOUT],
        $sformatf("FLAGS 0x%08h: loss and lock, no timeout", flags));
  check(irq === 1'b1, "irq high");

  // back on the narrow set, tracking the ramp
  start = cycle;
  do begin
    wait_clocks(NARROW_TRACK_POLL_CLOCKS);
    cpll_read_state(state, track_set, d);
    if (cycle - start > NARROW_TRACK_CLOCKS || !carrier_locked()) break;
  end while (!(track_set && d == 10));
  $display("10 Hz set reached %0d clocks after lock", cycle - start);
  wait_clocks(128_000);
  check(carrier_locked(), "lock held on the 10 Hz set after the relock");
  acq_check_doppler(NARROW_RATE_HZ_S);
endtask
