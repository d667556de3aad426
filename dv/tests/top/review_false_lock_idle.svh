// review_false_lock_idle: loop started on the 80 kHz line of idle TC, the false-lock detector
// must step it onto the carrier, and the readouts must hold their bounds under the modulation
// About 8.6e6 clocks.

localparam real FALSE_LOCK_CARRIER_HZ = 20.0e3;
localparam real FALSE_LOCK_SC_HZ = 64.0e3;
localparam real FALSE_LOCK_BIT_RATE = 32.0e3;
localparam real FALSE_LOCK_INDEX_RAD = 1.5;
localparam real FALSE_LOCK_RANGE_CLOCK_HZ = 100.0e3;
localparam real FALSE_LOCK_AMP = 0.2;
localparam real FALSE_LOCK_CN0 = 75.0;
localparam int FALSE_LOCK_SEG = 8;  // 256 us segments
localparam int FALSE_LOCK_NSEG = 4;  // 16 segments, 4.1 ms per decision
localparam real FALSE_LOCK_RATIO = 4.0;
localparam longint unsigned FALSE_LOCK_DECISION_CLOCKS = (64'd1 << (FALSE_LOCK_SEG +
                                                                     FALSE_LOCK_NSEG)) * 64;
// further readouts at spacings that are no multiple of a line period, over 3.2 ms
localparam int FALSE_LOCK_READOUTS = 16;
localparam longint unsigned FALSE_LOCK_READOUT_GAP = 12_813;

function automatic logic [31:0] fl_offset_word(input real hz);
  return 32'($rtoi($floor(hz / 1.0e6 * 16777216.0 + 0.5)));
endfunction

task automatic false_lock_report();
  logic [31:0] word;
  real hz;
  stat_read(RBX_BLK_CPLL, RBX_CPLL_S_STATE, word);
  cpll_read_doppler(hz);
  $display("carrier loop: state %0d, lock %0d, false lock %0d, index %0d, lower side %0d, %.1f Hz",
           word[2:0], word[RBX_CPLL_STATE_LOCK], word[RBX_CPLL_STATE_FALSE_LOCK],
           word[RBX_CPLL_STATE_FL_INDEX_LSB+:2], word[RBX_CPLL_STATE_FL_SIDE_LSB], hz);
  for (int k = 0; k < RBX_CPLL_FL_N; k++) begin
    stat_read(RBX_BLK_CPLL, RBX_CPLL_S_FL_POWER0 + k, word);
    $display("  offset %0d: upper power %0d, lower power %0d", k, word[15:0], word[31:16]);
  end
endtask

task automatic test_review_false_lock_idle();
  cpll_setup_t setup;
  longint unsigned clocks;
  logic [31:0] flags;
  logic [31:0] state_word;
  logic [31:0] events;
  real line_hz;
  real seen;
  real rate;
  real rate_low;
  real rate_high;
  set_watchdog(3_000_000 + ACQ_READOUT_CLOCKS);
  start_up();

  // idle TC: lines at 48 and 80 kHz from the carrier, none at 64 kHz
  uplink_carrier(FALSE_LOCK_AMP, FALSE_LOCK_CARRIER_HZ, 0.0, FALSE_LOCK_CN0);
  u_gen.set_tc(FALSE_LOCK_INDEX_RAD, FALSE_LOCK_SC_HZ, FALSE_LOCK_BIT_RATE, 1);

  // preset on the upper 80 kHz line, detector on the subcarrier, its two lines and a range clock
  line_hz = FALSE_LOCK_CARRIER_HZ + FALSE_LOCK_SC_HZ + FALSE_LOCK_BIT_RATE / 2.0;
  ddc_enable();
  setup = cpll_default(line_hz);
  cpll_write(setup);
  cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_FL_CTRL,
            (32'(FALSE_LOCK_SEG) << RBX_CPLL_FL_SEG_LSB) |
            (32'(FALSE_LOCK_NSEG) << RBX_CPLL_FL_NSEG_LSB) |
            (32'($rtoi(
            FALSE_LOCK_RATIO * 256.0)) << RBX_CPLL_FL_RATIO_LSB));
  cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_FL_OFFSET0, fl_offset_word(FALSE_LOCK_SC_HZ));
  cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_FL_OFFSET0 + 1, fl_offset_word(
            FALSE_LOCK_SC_HZ - FALSE_LOCK_BIT_RATE / 2.0));
  cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_FL_OFFSET0 + 2, fl_offset_word(
            FALSE_LOCK_SC_HZ + FALSE_LOCK_BIT_RATE / 2.0));
  cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_FL_OFFSET0 + 3, fl_offset_word(FALSE_LOCK_RANGE_CLOCK_HZ));
  cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_CTRL,
            (32'd1 << RBX_CPLL_CTRL_EN) | (32'd1 << RBX_CPLL_CTRL_PRESET_EN) |
            (32'd1 << RBX_CPLL_CTRL_FL_EN) | (32'd1 << RBX_CPLL_CTRL_FL_STEP));
  reg_write(RBX_SYS_IRQ_EN, 32'd1 << RBX_FLAG_CPLL_FALSE_LOCK);
  commit((1 << RBX_GRP_DDC) | (1 << RBX_GRP_CPLL), 2000);

  // lock on the line, then the false lock flagged
  clocks = cycle;
  while (!carrier_locked() && irq !== 1'b1 && cycle - clocks < 900_000) wait_clocks(64);
  if (!carrier_locked() && irq !== 1'b1) begin
    false_lock_report();
    fail("neither lock on the 80 kHz line nor a false-lock flag within 900000 clocks");
  end
  $display("lock on the 80 kHz line %0d clocks after the commit", cycle - clocks);
  clocks = cycle;
  while (irq !== 1'b1 && cycle - clocks < 8 * FALSE_LOCK_DECISION_CLOCKS) wait_clocks(64);
  false_lock_report();
  if (irq !== 1'b1)
    fail($sformatf("no false-lock flag within %0d clocks of lock", 8 * FALSE_LOCK_DECISION_CLOCKS));
  $display("false lock flagged %0d clocks after lock", cycle - clocks);
  stat_read(RBX_BLK_CPLL, RBX_CPLL_S_STATE, state_word);
  check(state_word[RBX_CPLL_STATE_FALSE_LOCK], "false lock seen in STATE");
  check(state_word[RBX_CPLL_STATE_FL_SIDE_LSB] == 1'b1, "carrier side (lower) stronger");
  check(state_word[RBX_CPLL_STATE_FL_INDEX_LSB+:2] == 2'd2, $sformatf(
        "step by the 80 kHz offset (index 2), index %0d seen",
        state_word[RBX_CPLL_STATE_FL_INDEX_LSB+:2]
        ));
  reg_write(RBX_SYS_FLAGS, 32'd1 << RBX_FLAG_CPLL_FALSE_LOCK);

  // on the carrier after the step
  wait_clocks(64_000);
  cpll_read_doppler(seen);
  $display("frequency integrator %.1f Hz after the step (carrier %.1f Hz, line %.1f Hz)", seen,
           FALSE_LOCK_CARRIER_HZ, line_hz);
  check(seen - FALSE_LOCK_CARRIER_HZ < 500.0 && FALSE_LOCK_CARRIER_HZ - seen < 500.0, $sformatf(
        "frequency %.1f Hz after the step", seen));
  wait_lock(800_000, clocks);
  $display("lock on the carrier %0d clocks after the step", clocks + 64_000);
  wait_clocks(2 * FALSE_LOCK_DECISION_CLOCKS);
  check(carrier_locked(), "lock held on the carrier");
  read_flags(flags);
  check(!flags[RBX_FLAG_CPLL_FALSE_LOCK], "no false lock on the carrier");
  stat_read(RBX_BLK_CPLL, RBX_CPLL_S_EVENTS, events);
  check(events[31:24] == 8'd1, $sformatf("%0d false-lock events", events[31:24]));
  wait_clocks(ACQ_READOUT_CLOCKS - 2 * FALSE_LOCK_DECISION_CLOCKS);
  acq_check_doppler(0.0);

  // the rate readout at other phases of the modulation lines
  rate_low = 1.0e9;
  rate_high = -1.0e9;
  for (int k = 0; k < FALSE_LOCK_READOUTS; k++) begin
    wait_clocks(FALSE_LOCK_READOUT_GAP);
    cpll_read_rate(rate);
    if (rate < rate_low) rate_low = rate;
    if (rate > rate_high) rate_high = rate;
  end
  $display("rate readouts from %.1f to %.1f Hz/s over %0d readouts", rate_low, rate_high,
           FALSE_LOCK_READOUTS);
  check(rate_high < ACQ_RATE_TOL * 1.0e3 && -rate_low < ACQ_RATE_TOL * 1.0e3, $sformatf(
        "rate readouts from %.1f to %.1f Hz/s", rate_low, rate_high));
endtask
