// rng_delay_*: mean turnaround delay by correlating the downlink against the uplink code
// rng_phase_sweep: the same at 2 Mchip/s with the arrival phase stepped across one 8 Msps sample
// Lengths in clocks: 2 Mchip/s 0.66 M, 1 Mchip/s 0.88 M, 500 kchip/s 1.37 M, 100 kchip/s 4.6 M,
// the sweep 3.0 M.

localparam int RNG_SEGMENTS = 8;
localparam int RNG_SWEEP_STEPS = 8;

// Recording of at least 512 chips, 2^17 clocks and 20 loop time constants, plus the lag range.
// Slow chip rates need the last, because the noise-free loop still wanders by a few ns there.
function automatic int rng_record_clocks();
  int clocks;
  int loop_clocks;
  clocks = $rtoi(512.0 * FS_HZ / rng_chip_rate);
  loop_clocks = $rtoi(20.0 / rng_wn * FS_HZ);
  if (clocks < loop_clocks) clocks = loop_clocks;
  if (clocks < 131072) clocks = 131072;
  void'($value$plusargs("RNG_RECORD=%d", clocks));
  return clocks + RNG_LAG_MAX + RNG_LAG_MARGIN;
endfunction

// settling after code lock: ten loop time constants
function automatic longint unsigned rng_settle_clocks();
  return longint'(10.0 / rng_wn * FS_HZ);
endfunction

// code lock wait: four windows plus the clock-tracking handover
function automatic longint unsigned rng_code_lock_clocks();
  return longint'(4.0 * rng_window * FS_HZ / rng_chip_rate) + 200_000;
endfunction

task automatic rng_check_locked(input string what);
  logic [31:0] state;
  logic [31:0] flags;
  stat_read(RBX_BLK_RDLL, RBX_RDLL_S_STATE, state);
  read_flags(flags);
  check(rng_code_locked_word(state), $sformatf("%s: code lock held (STATE 0x%08h)", what, state));
  check(!flags[RBX_FLAG_RDLL_LOSS], $sformatf("%s: no loss of code lock", what));
  check(!flags[RBX_FLAG_RDLL_SAT], $sformatf("%s: no DLL saturation", what));
  check(carrier_locked(), $sformatf("%s: carrier lock held", what));
  check(u_dut.u_rgen_chk.check_count != 0, $sformatf(
        "%s: regenerated chip count checked in code lock", what));
endtask

// Doppler and chip rate of a name rng_delay_<doppler>_<rate>, for example rng_delay_m200k_500k
real rng_point_doppler_hz;
real rng_point_rate;

function automatic bit rng_delay_point(input string name);
  string doppler_names[5] = '{"m200k", "m100k", "0", "p100k", "p200k"};
  real doppler_hz[5] = '{-200.0e3, -100.0e3, 0.0, 100.0e3, 200.0e3};
  string rate_names[4] = '{"2m", "1m", "500k", "100k"};
  real rate[4] = '{2.0e6, 1.0e6, 500.0e3, 100.0e3};
  for (int d = 0; d < 5; d++) begin
    for (int r = 0; r < 4; r++) begin
      if (name == {"rng_delay_", doppler_names[d], "_", rate_names[r]}) begin
        rng_point_doppler_hz = doppler_hz[d];
        rng_point_rate = rate[r];
        return 1'b1;
      end
    end
  end
  return 1'b0;
endfunction

task automatic test_rng_delay(input real doppler_hz, input real chip_rate);
  longint unsigned lock_clocks;
  real mean_ns;
  real spread_ns;
  rng_set_code(6, 2, 7, 11, 15, 19, 23, 2);
  rng_rate_settings(chip_rate);
  set_watchdog(
      1_400_000 + rng_code_lock_clocks() + rng_settle_clocks() +
               longint'(rng_record_clocks()) + 100_000);
  rng_start(doppler_hz, 999.0, 1'b1);
  rng_wait_code_lock(rng_code_lock_clocks(), lock_clocks);
  $display("code lock %0d clocks after carrier lock", lock_clocks);
  wait_clocks(rng_settle_clocks());
  clear_flags();

  rng_measure_delay(rng_record_clocks(), RNG_SEGMENTS, mean_ns, spread_ns);
  $display(
      "RNG_RESULT %s doppler %.0f Hz rate %.0f chip/s delay %.3f ns (%.3f clocks) spread %.3f ns over %0d segments of %0d clocks",
      test_name, doppler_hz, chip_rate, mean_ns, mean_ns / RNG_CLOCK_NS, spread_ns, RNG_SEGMENTS,
      rng_record_clocks() / RNG_SEGMENTS);
  rng_check_locked("after the measurement");
  rng_check_nominal(mean_ns, test_name);
endtask

// The arrival phase moves by one clock per step: the uplink chip rate is raised by 1e-4 for
// 10000 clocks, which adds 1/32 chip at 2 Mchip/s.
task automatic test_rng_phase_sweep();
  longint unsigned lock_clocks;
  real mean_ns[RNG_SWEEP_STEPS];
  real spread_ns;
  real low;
  real high;
  rng_set_code(6, 2, 7, 11, 15, 19, 23, 2);
  rng_rate_settings(2.0e6);
  set_watchdog(
      1_400_000 + rng_code_lock_clocks() +
               RNG_SWEEP_STEPS * (rng_settle_clocks() + longint'(rng_record_clocks()) + 20_000));
  rng_start(0.0, 999.0, 1'b1);
  rng_wait_code_lock(rng_code_lock_clocks(), lock_clocks);
  wait_clocks(rng_settle_clocks());
  clear_flags();

  low  = 1.0e30;
  high = -1.0e30;
  for (int step = 0; step < RNG_SWEEP_STEPS; step++) begin
    if (step > 0) begin
      u_gen.set_ranging(RNG_UP_INDEX, rng_chip_rate * 1.0001, 0);
      wait_clocks(10_000);
      u_gen.set_ranging(RNG_UP_INDEX, rng_chip_rate, 0);
      wait_clocks(rng_settle_clocks());
    end
    rng_measure_delay(rng_record_clocks(), RNG_SEGMENTS, mean_ns[step], spread_ns);
    $display("RNG_RESULT %s step %0d arrival +%0d/8 sample delay %.3f ns spread %.3f ns",
             test_name, step, step, mean_ns[step], spread_ns);
    if (mean_ns[step] < low) low = mean_ns[step];
    if (mean_ns[step] > high) high = mean_ns[step];
    rng_check_nominal(mean_ns[step], $sformatf("step %0d", step));
  end
  $display("RNG_RESULT %s delay range %.3f ns to %.3f ns (%.3f ns) over %0d steps of one clock",
           test_name, low, high, high - low, RNG_SWEEP_STEPS);
  check(high - low <= 2.0 * RNG_DELAY_TOL_NS, $sformatf(
        "delay moves by %.3f ns with the arrival phase", high - low));
  rng_check_locked("after the sweep");
endtask
