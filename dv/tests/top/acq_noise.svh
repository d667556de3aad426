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

// lock_noise_alone: the carrier loop pulls in on noise alone at the reset settings of the lock
// detector (w = 14, c = 0.5, FLOOR 1024, LOCK_CNT 8). About 1.33e7 clocks (100 lock windows).
// The specification gives a window pass probability of 6.82e-3 and a noise shape of 1.1185.

localparam int NOISE_WINDOWS = 100;
localparam longint unsigned NOISE_WINDOW_CLOCKS = (64'd1 << 14) * 8;
localparam real NOISE_PASS_PROBABILITY = 6.82e-3;
localparam int NOISE_PASS_MAX = 5;  // Poisson tail beyond 5 at a mean of 0.68 is 1.2e-4
localparam real NOISE_SHAPE = 1.1185;
localparam real NOISE_SHAPE_TOL = 0.35;  // 3.5 standard errors of a 100-window mean

task automatic test_lock_noise_alone();
  cpll_setup_t setup;
  logic [31:0] k1, k2, k3;
  logic [31:0] word;
  logic [31:0] iq;
  logic [31:0] power;
  logic [31:0] flags;
  int passes;
  real shape_sum;
  real shape;
  real i_mean;
  real q_mean;
  set_watchdog(NOISE_WINDOWS * NOISE_WINDOW_CLOCKS + 600_000);
  start_up();

  uplink_carrier(ACQ_UPLINK_AMP, 20.0e3, 0.0, ACQ_UPLINK_CN0);
  u_gen.set_enable(1'b0);
  reg_write(RBX_SYS_IRQ_EN, 32'd1 << RBX_FLAG_CPLL_LOCK);
  ddc_enable();

  // loop gains and a preset search, every lock setting left at its reset value
  setup = cpll_default(20.0e3);
  cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_LOOP,
            (32'(setup.wide_d) << RBX_CPLL_LOOP_WIDE_D_LSB) |
            (32'(setup.track_d) << RBX_CPLL_LOOP_TRACK_D_LSB) |
            (32'(setup.amp_shift) << RBX_CPLL_LOOP_AMP_SHIFT_LSB));
  cpll_gains(setup.wide_bl_hz, setup.wide_d, k1, k2, k3);
  cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_WIDE_K1, k1);
  cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_WIDE_K2, k2);
  cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_WIDE_K3, k3);
  cpll_gains(setup.track_bl_hz, setup.track_d, k1, k2, k3);
  cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_TRACK_K1, k1);
  cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_TRACK_K2, k2);
  cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_TRACK_K3, k3);
  cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_AMP_FLOOR, 32'(setup.amp_floor));
  cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_CTRL,
            (32'd1 << RBX_CPLL_CTRL_EN) | (32'd1 << RBX_CPLL_CTRL_PRESET_EN));
  for (int w = RBX_CPLL_W_LOCK; w <= RBX_CPLL_W_HANDOVER; w++) begin
    if (w == RBX_CPLL_W_TIMEOUT) continue;
    reg_read(u_ref.cfg_addr(RBX_BLK_CPLL, w), word);
    check(word == u_ref.cfg_reset_value(RBX_BLK_CPLL, w), $sformatf(
          "carrier word %0d at its reset value 0x%08h", w, word));
  end
  commit((1 << RBX_GRP_DDC) | (1 << RBX_GRP_CPLL), 2000);

  // one read in the middle of every window, after its decision
  wait_clocks(NOISE_WINDOW_CLOCKS + NOISE_WINDOW_CLOCKS / 2);
  passes = 0;
  shape_sum = 0.0;
  for (int k = 0; k < NOISE_WINDOWS; k++) begin
    stat_read(RBX_BLK_CPLL, RBX_CPLL_S_LOCK_RUN, word);
    stat_read(RBX_BLK_CPLL, RBX_CPLL_S_LOCK_IQ, iq);
    stat_read(RBX_BLK_CPLL, RBX_CPLL_S_LOCK_POWER, power);
    if (word[7:0] != 8'd0) passes++;
    i_mean = $itor($signed(iq[15:0]));
    q_mean = $itor($signed(iq[31:16]));
    check(power[23:0] != 0, "window power measured");
    if (power[23:0] != 0)
      shape_sum += (i_mean * i_mean + q_mean * q_mean) * 16384.0 / (256.0 * $itor(power[23:0]));
    check(!carrier_locked(), $sformatf("no lock on noise, window %0d", k));
    wait_clocks(NOISE_WINDOW_CLOCKS - 60);
  end
  shape = shape_sum / $itor(NOISE_WINDOWS);
  read_flags(flags);
  $display("%0d windows of noise: %0d passed (%.2f expected), noise shape %.3f (%.4f expected)",
           NOISE_WINDOWS, passes, NOISE_PASS_PROBABILITY * NOISE_WINDOWS, shape, NOISE_SHAPE);
  check(passes <= NOISE_PASS_MAX, $sformatf("%0d passing windows", passes));
  check(shape > NOISE_SHAPE * (1.0 - NOISE_SHAPE_TOL) && shape < NOISE_SHAPE * (1.0 +
        NOISE_SHAPE_TOL), $sformatf("noise shape %.3f", shape));
  check(!flags[RBX_FLAG_CPLL_LOCK] && irq === 1'b0, $sformatf("FLAGS 0x%08h: no CPLL_LOCK", flags));
  stat_read(RBX_BLK_CPLL, RBX_CPLL_S_EVENTS, word);
  check(word[7:0] == 8'd0, $sformatf("%0d lock events", word[7:0]));
endtask
