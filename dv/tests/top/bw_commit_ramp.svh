// bw_commit_ramp: bandwidth and dump-length commits under a 10 kHz/s ramp
// 1.7e6 clocks.

localparam real SLIP_LIMIT_CYCLES = 0.5;

// Watch the carrier phase error against its mean stats_before the commit.
task automatic watch_phase_error(input real reference, input longint unsigned clocks,
                                 inout real worst);
  for (longint unsigned k = 0; k < clocks; k++) begin
    real deviation;
    @(negedge clk);
    deviation = phase_error_cycles - reference;
    if (deviation < 0.0) deviation = -deviation;
    if (deviation > worst) worst = deviation;
  end
endtask

task automatic commit_track_set(input real bl_hz, input int d, input int wide_d);
  logic [31:0] k1, k2, k3;
  cpll_gains(bl_hz, d, k1, k2, k3);
  cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_LOOP,
            (32'(wide_d) << RBX_CPLL_LOOP_WIDE_D_LSB) | (32'(d) << RBX_CPLL_LOOP_TRACK_D_LSB) |
            (32'd4 << RBX_CPLL_LOOP_AMP_SHIFT_LSB));
  cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_TRACK_K1, k1);
  cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_TRACK_K2, k2);
  cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_TRACK_K3, k3);
  commit(1 << RBX_GRP_CPLL, 140_000);
endtask

task automatic test_bw_commit_ramp();
  cpll_setup_t setup;
  longint unsigned lock_clocks;
  stats_t stats_before;
  real reference;
  real worst;
  logic [31:0] state;
  longint unsigned start;
  set_watchdog(3_400_000);
  start_up();
  uplink_carrier(0.5, 150.0e3, 10.0e3, 999.0);

  ddc_enable();
  setup = cpll_default(150.0e3 + 100.0);
  cpll_write(setup);
  commit((1 << RBX_GRP_DDC) | (1 << RBX_GRP_CPLL), 2000);
  wait_lock(900_000, lock_clocks);

  // the hand-over reaches the tracking set 16 time constants of the 1 kHz set after lock
  start = cycle;
  do begin
    wait_clocks(4_000);
    stat_read(RBX_BLK_CPLL, RBX_CPLL_S_STATE, state);
  end while (!state[RBX_CPLL_STATE_TRACK_SET] && cycle - start < 1_000_000);
  check(state[RBX_CPLL_STATE_TRACK_SET], "tracking set reached after lock");
  wait_clocks(64_000);

  // reference phase error on the first tracking set
  stats_before = stats_empty();
  for (int k = 0; k < 64_000; k++) begin
    @(negedge clk);
    stats_before = stats_add(stats_before, phase_error_cycles);
  end
  reference = stats_mean(stats_before);
  worst = stats_before.high - reference;
  if (reference - stats_before.low > worst) worst = reference - stats_before.low;
  $display("phase error stats_before the commits: mean %.4f cycle, rms %.5f cycle", reference,
           stats_rms_about_mean(stats_before));

  // 300 Hz at d = 6 -> 3 kHz at d = 3 -> 300 Hz at d = 6 -> 10 Hz at d = 10
  fork
    begin
      commit_track_set(3000.0, 3, 3);
      wait_clocks(128_000);
      commit_track_set(300.0, 6, 3);
      wait_clocks(128_000);
      commit_track_set(30.0, 10, 3);
      wait_clocks(256_000);
    end
    watch_phase_error(reference, 128_000 + 128_000 + 256_000 + 3 * 140_000, worst);
  join_any
  disable fork;
  $display("largest phase-error excursion through the commits: %.4f cycle (limit %.2f)", worst,
           SLIP_LIMIT_CYCLES);
  check(worst < SLIP_LIMIT_CYCLES, $sformatf("phase error excursion %.4f cycle", worst));
  check(carrier_locked(), "lock held through the commits");
  stat_read(RBX_BLK_CPLL, RBX_CPLL_S_STATE, state);
  check(state[RBX_CPLL_STATE_D_LSB+:4] == 4'd10, $sformatf(
        "dump exponent in use %0d", state[RBX_CPLL_STATE_D_LSB+:4]));
endtask
