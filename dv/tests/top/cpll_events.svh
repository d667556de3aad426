// review_false_lock_once: with the false-lock step off, one event per detection while the loop sits
// on the upper sideband of a PM tone (about 1.5e6 clocks).
// review_sat_preset: a saturated phase error on the first update after a preset raises the
// saturation event (about 0.1e6 clocks).

// PM tone of 1 rad at 60 kHz: sidebands at J1(1) = 0.44 of the carrier amplitude and the carrier at
// J0(1) = 0.77, so on the upper sideband the 60 kHz offset sees the carrier on its lower side and
// the second sideband (J2(1) = 0.11) on its upper side, a power ratio of about 45.
localparam real FL_ONCE_CARRIER_HZ = 20.0e3;
localparam real FL_ONCE_TONE_HZ = 60.0e3;
localparam real FL_ONCE_INDEX_RAD = 1.0;
localparam real FL_ONCE_AMP = 0.3;
localparam real FL_ONCE_SIDEBAND = 0.44;
localparam real FL_ONCE_CN0 = 75.0;
localparam real FL_ONCE_RATIO = 4.0;
localparam int FL_ONCE_SEG = 7;  // 128 us segments
localparam int FL_ONCE_NSEG = 3;  // 8 segments, 1 ms per decision
localparam longint unsigned FL_ONCE_DECISION_CLOCKS = (64'd1 << (FL_ONCE_SEG + FL_ONCE_NSEG)) * 64;
localparam int FL_ONCE_HOLD_DECISIONS = 10;
localparam longint unsigned FL_ONCE_LOCK_MAX = 900_000;

task automatic fl_once_offset(input bit on);
  cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_FL_OFFSET0, on ? fl_offset_word(FL_ONCE_TONE_HZ) : 32'd0);
endtask

task automatic fl_once_count(output int count);
  logic [31:0] events;
  stat_read(RBX_BLK_CPLL, RBX_CPLL_S_EVENTS, events);
  count = int'(events[31:24]);
endtask

// waits up to `decisions` decisions for the false-lock flag, and returns whether it came
task automatic fl_once_wait_flag(input int decisions, output bit seen);
  longint unsigned start;
  start = cycle;
  while (irq !== 1'b1 && cycle - start < longint'(decisions) * FL_ONCE_DECISION_CLOCKS)
    wait_clocks(64);
  seen = (irq === 1'b1);
endtask

// The flag is cleared and must stay clear for `decisions` decisions while the count holds.
task automatic fl_once_hold(input int decisions, input int expect_count, input string what);
  logic [31:0] flags;
  int count;
  reg_write(RBX_SYS_FLAGS, 32'd1 << RBX_FLAG_CPLL_FALSE_LOCK);
  wait_clocks(longint'(decisions) * FL_ONCE_DECISION_CLOCKS);
  read_flags(flags);
  fl_once_count(count);
  check(!flags[RBX_FLAG_CPLL_FALSE_LOCK], $sformatf(
        "%s: no new false-lock event in %0d decisions", what, decisions));
  check(count == expect_count, $sformatf("%s: %0d false-lock events counted, %0d expected", what,
                                         count, expect_count));
  check(carrier_locked(), $sformatf("%s: carrier lock held", what));
endtask

task automatic test_cpll_false_lock_once();
  cpll_setup_t setup;
  longint unsigned clocks;
  logic [31:0] state_word;
  real line_hz;
  real seen_hz;
  int count;
  bit seen;
  set_watchdog(FL_ONCE_LOCK_MAX + 2_000_000);
  start_up();

  // loop preset on the upper sideband, step off
  uplink_carrier(FL_ONCE_AMP, FL_ONCE_CARRIER_HZ, 0.0, FL_ONCE_CN0);
  u_gen.set_tc(FL_ONCE_INDEX_RAD, FL_ONCE_TONE_HZ, 1000.0, 2);
  line_hz = FL_ONCE_CARRIER_HZ + FL_ONCE_TONE_HZ;
  ddc_enable();
  setup = cpll_default(line_hz);
  setup.amp_floor = amp_floor_for(FL_ONCE_AMP * FL_ONCE_SIDEBAND);
  cpll_write(setup);
  cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_FL_CTRL,
            (32'(FL_ONCE_SEG) << RBX_CPLL_FL_SEG_LSB) | (32'(FL_ONCE_NSEG) << RBX_CPLL_FL_NSEG_LSB) |
            (32'($rtoi(FL_ONCE_RATIO * 256.0)) << RBX_CPLL_FL_RATIO_LSB));
  fl_once_offset(1'b1);
  cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_CTRL,
            (32'd1 << RBX_CPLL_CTRL_EN) | (32'd1 << RBX_CPLL_CTRL_PRESET_EN) |
            (32'd1 << RBX_CPLL_CTRL_FL_EN));
  reg_write(RBX_SYS_IRQ_EN, 32'd1 << RBX_FLAG_CPLL_FALSE_LOCK);
  commit((1 << RBX_GRP_DDC) | (1 << RBX_GRP_CPLL), 2000);
  wait_lock(FL_ONCE_LOCK_MAX, clocks);
  $display("lock on the upper sideband after %0d clocks", clocks);

  // first detection
  fl_once_wait_flag(8, seen);
  false_lock_report();
  if (!seen) fail("no false-lock flag within 8 decisions of lock on the sideband");
  fl_once_count(count);
  check(count == 1, $sformatf("%0d false-lock events at the first detection", count));
  stat_read(RBX_BLK_CPLL, RBX_CPLL_S_STATE, state_word);
  check(state_word[RBX_CPLL_STATE_FALSE_LOCK], "false lock seen in STATE");
  check(state_word[RBX_CPLL_STATE_FL_SIDE_LSB] == 1'b1, "carrier side (lower) stronger");
  fl_once_hold(FL_ONCE_HOLD_DECISIONS, 1, "still on the sideband");
  cpll_read_doppler(seen_hz);
  check(seen_hz - line_hz < 500.0 && line_hz - seen_hz < 500.0, $sformatf(
        "loop still on the sideband (%.1f Hz, sideband %.1f Hz) with the step off", seen_hz,
        line_hz));

  // offset off: no detection
  fl_once_offset(1'b0);
  commit(1 << RBX_GRP_CPLL, 20_000);
  fl_once_hold(4, 1, "offset off");

  // offset back: a new detection and again one event
  fl_once_offset(1'b1);
  commit(1 << RBX_GRP_CPLL, 20_000);
  fl_once_wait_flag(8, seen);
  check(seen, "second detection flagged after the offset is back");
  fl_once_count(count);
  check(count == 2, $sformatf("%0d false-lock events after the second detection", count));
  fl_once_hold(FL_ONCE_HOLD_DECISIONS, 2, "second detection");
endtask

// ---------------------------------------------------------------------

localparam real SAT_PRESET_HZ = 50.0e3;
localparam int SAT_PRESET_D = 10;
localparam int SAT_PRESET_ATTEMPTS = 6;
localparam int SAT_PRESET_FLOOR_ATTEMPTS = 2;
localparam real SAT_PRESET_AMP = 0.5;
localparam int SAT_PRESET_APPLY_CLOCKS = 48;

// Long dumps leave time to read PHASE_ERR between the first and the second update. The floor
// is off (it acts as one dump LSB), so while the amplitude estimate is empty the detector gain is
// that of a unit amplitude and any carrier saturates it. Two more attempts set the floor to half the
// carrier, as the numerics section advises, which keeps the first error within a few radians.
task automatic test_cpll_sat_preset();
  cpll_setup_t setup;
  logic [31:0] flags;
  logic [31:0] error_word;
  logic [31:0] recip;
  longint unsigned start;
  int saturated;
  set_watchdog(1_500_000);
  start_up();
  uplink_carrier(SAT_PRESET_AMP, SAT_PRESET_HZ, 0.0, 70.0);
  ddc_enable();
  setup = cpll_default(SAT_PRESET_HZ + 100.0);
  setup.wide_bl_hz = 10.0;
  setup.wide_d = SAT_PRESET_D;
  setup.track_bl_hz = 10.0;
  setup.track_d = SAT_PRESET_D;
  setup.amp_floor = 0;
  commit(1 << RBX_GRP_DDC, 100);

  saturated = 0;
  for (int attempt = 0; attempt < SAT_PRESET_ATTEMPTS + SAT_PRESET_FLOOR_ATTEMPTS; attempt++) begin
    int error_value;
    bit floored;
    floored = (attempt >= SAT_PRESET_ATTEMPTS);
    if (floored) setup.amp_floor = 2 * amp_floor_for(SAT_PRESET_AMP);
    cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_CTRL, 32'd0);
    commit(1 << RBX_GRP_CPLL, 100);
    wait_clocks(1000 + 1531 * attempt);
    clear_flags();
    cpll_write(setup);
    xc_word_clock.delete();
    xc_watch = 1'b1;
    commit(1 << RBX_GRP_CPLL, 100);

    // the preset's word, then the word of the first update
    start = cycle;
    while (xc_word_clock.size() < 1 && cycle - start < 200) @(negedge clk);
    check(xc_word_clock.size() >= 1, "preset word on enable");
    while (longint'(cycle) < xc_word_clock[0] + SAT_PRESET_APPLY_CLOCKS + 2) @(negedge clk);
    check(u_ref.sign_extend_fcw(u_dut.cpll_freq) == u_ref.hz_to_fcw(setup.preset_hz),
          "preset word applied");
    read_flags(flags);
    check(!flags[RBX_FLAG_CPLL_SAT], "no saturation event before the first update");
    while (xc_word_clock.size() < 2 && cycle - start < (64'd8 << SAT_PRESET_D) + 400)
      @(negedge clk);
    xc_watch = 1'b0;
    check(xc_word_clock.size() == 2, "one word for the first update");
    stat_read(RBX_BLK_CPLL, RBX_CPLL_S_PHASE_ERR, error_word);
    read_flags(flags);
    stat_read(RBX_BLK_CPLL, RBX_CPLL_S_RECIP, recip);
    error_value = int'($signed(error_word[23:0]));
    $display("attempt %0d: first update's phase error %0d (%.3f rad), RECIP 0x%08h, FLAGS.CPLL_SAT %0b",
             attempt, error_value, $itor(error_value) / 65536.0, recip, flags[RBX_FLAG_CPLL_SAT]);
    if (floored) begin
      check(error_value < 4 * 65536 && error_value > -4 * 65536, $sformatf(
            "attempt %0d: first phase error %.3f rad within 4 rad with the floor at half the carrier",
            attempt, $itor(error_value) / 65536.0));
      check(!flags[RBX_FLAG_CPLL_SAT], $sformatf(
            "attempt %0d: no saturation event with the floor at half the carrier", attempt));
    end else if (error_value >= 8388607 || error_value <= -8388607) begin
      saturated++;
      check(flags[RBX_FLAG_CPLL_SAT], $sformatf(
            "attempt %0d: saturated phase error on the first update after the preset raises evt_sat",
            attempt));
    end else begin
      check(!flags[RBX_FLAG_CPLL_SAT], $sformatf(
            "attempt %0d: no saturation event without a saturated phase error", attempt));
    end
  end
  check(saturated > 0, $sformatf("%0d of %0d first updates without a floor saturated the phase error",
                                 saturated, SAT_PRESET_ATTEMPTS));
endtask
