// Turnaround delay against the sub-clock arrival phase, the chip count and SFDR while ranging

localparam real RNG_QUARTER_NS = RNG_CLOCK_NS / 4.0;
localparam int RNG_ARRIVAL_STEPS = 32;
localparam int RNG_ARRIVAL_GROUP = 8;
localparam int RNG_ARRIVAL_SEGMENTS = 16;
localparam real RNG_STDERR_MAX_NS = 0.2;
localparam real RNG_SUB_PATH_CLOCKS = 0.37;

// ---------------------------------------------------------------------
// arrival phase

// Test names: rng_arrival_<rate>_<carrier>_q<k> is the single point of a path delay of k quarter
// clocks, and rng_arrival_<rate>_<carrier>_g<j> the eight points from 8j to 8j + 7, for example
// rng_arrival_2m_p45_q3 or rng_arrival_100k_p0_g2. The carrier is the uplink's phase in degrees.
real rng_arrival_rate;
real rng_arrival_carrier_deg;
int rng_arrival_first;
int rng_arrival_count;

function automatic bit rng_arrival_point(input string name);
  string rate_names[2] = '{"2m", "100k"};
  real rates[2] = '{2.0e6, 100.0e3};
  string carrier_names[2] = '{"p0", "p45"};
  real carrier_deg[2] = '{0.0, 45.0};
  for (int r = 0; r < 2; r++) begin
    for (int c = 0; c < 2; c++) begin
      string stem;
      stem = {"rng_arrival_", rate_names[r], "_", carrier_names[c], "_"};
      for (int k = 0; k < RNG_ARRIVAL_STEPS; k++) begin
        bit single;
        bit group;
        single = name == {stem, $sformatf("q%0d", k)};
        group = k < RNG_ARRIVAL_STEPS / RNG_ARRIVAL_GROUP && name == {stem, $sformatf("g%0d", k)};
        if (single || group) begin
          rng_arrival_rate = rates[r];
          rng_arrival_carrier_deg = carrier_deg[c];
          rng_arrival_first = single ? k : k * RNG_ARRIVAL_GROUP;
          rng_arrival_count = single ? 1 : RNG_ARRIVAL_GROUP;
          return 1'b1;
        end
      end
    end
  end
  return 1'b0;
endfunction

// Record of the arrival points, whose 16 segments give the standard error. With twice the record
// of rng_delay_* a sub-clock point read 0.17 ns at 2 Mchip/s and 0.24 ns at 100 kchip/s, so we
// take four and six times it. +RNG_RECORD sets it.
function automatic int rng_arrival_record_clocks();
  int clocks;
  clocks = (rng_chip_rate < 300.0e3 ? 6 : 4) * (rng_record_clocks() - RNG_LAG_MAX - RNG_LAG_MARGIN);
  void'($value$plusargs("RNG_RECORD=%d", clocks));
  return clocks + RNG_LAG_MAX + RNG_LAG_MARGIN;
endfunction

// One measurement at the path in use: the delay less the path, against the nominal, with its
// standard error from the segments
task automatic rng_arrival_measure(input real path_ns, input string what, output real delay_ns,
                                   output real stderr_ns);
  real mean_ns;
  real spread_ns;
  rng_measure_delay(rng_arrival_record_clocks(), RNG_ARRIVAL_SEGMENTS, mean_ns, spread_ns);
  delay_ns  = mean_ns - path_ns;
  stderr_ns = rng_measure_stderr_ns();
  $display(
      "RESULT %s %s: turnaround %.3f ns (%.3f ns against the nominal %.3f ns), standard error %.3f ns, segments spread %.3f ns",
      test_name, what, delay_ns, delay_ns - rng_nominal_clocks * RNG_CLOCK_NS,
      rng_nominal_clocks * RNG_CLOCK_NS, stderr_ns, spread_ns);
  rng_check_nominal(delay_ns, what);
  check(stderr_ns <= RNG_STDERR_MAX_NS, $sformatf(
        "%s: standard error %.3f ns above %.1f ns, the record does not resolve the delay", what,
        stderr_ns, RNG_STDERR_MAX_NS));
endtask

// The path delay of channel 0 sets the arrival phase in quarter clocks, and its carrier phase stays
// put across the steps. The reset length is drawn per seed, so the 32 steps cover one 8 Msps
// sample from a random start.
task automatic test_rng_arrival(input real chip_rate, input real carrier_deg, input int first,
                                input int count);
  longint unsigned lock_clocks;
  real path_ns;
  real delay_ns;
  real stderr_ns;
  real low;
  real high;
  string what;
  rng_set_code(6, 2, 7, 11, 15, 19, 23, 2);
  rng_rate_settings(chip_rate);
  set_watchdog(
      1_400_000 + rng_code_lock_clocks() +
               count * (rng_settle_clocks() + longint'(rng_arrival_record_clocks()) + 20_000));
  u_gen.set_path(0, first * RNG_QUARTER_NS, carrier_deg * PI / 180.0);
  rng_start(0.0, 999.0, 1'b1);
  rng_wait_code_lock(rng_code_lock_clocks(), lock_clocks);
  $display("code lock %0d clocks after carrier lock", lock_clocks);
  wait_clocks(rng_settle_clocks());
  clear_flags();

  low  = 1.0e30;
  high = -1.0e30;
  for (int k = first; k < first + count; k++) begin
    path_ns = k * RNG_QUARTER_NS;
    if (k > first) begin
      u_gen.set_path(0, path_ns, carrier_deg * PI / 180.0);
      wait_clocks(rng_settle_clocks());
    end
    what = $sformatf("arrival +%0d/4 clock (path %.3f ns), carrier %.0f deg, %.0f chip/s", k,
                     path_ns, carrier_deg, chip_rate);
    rng_arrival_measure(path_ns, what, delay_ns, stderr_ns);
    if (delay_ns < low) low = delay_ns;
    if (delay_ns > high) high = delay_ns;
  end
  $display(
      "RESULT %s summary: %0d arrival phases from +%0d/4 clock, turnaround min %.3f ns max %.3f ns range %.3f ns (nominal %.3f ns)",
      test_name, count, first, low, high, high - low, rng_nominal_clocks * RNG_CLOCK_NS);
  rng_check_locked("after the arrival points");
endtask

// ---------------------------------------------------------------------
// chip count

// uplink code phase at adc_data, one entry a clock
localparam int RNG_UP_RING = 1024;
real rng_up_ring[RNG_UP_RING];

always @(posedge clk) rng_up_ring[cycle%RNG_UP_RING] = code_phase;

// uplink code phase latency clocks ago, linear between clocks
function automatic real rng_up_delayed(input real latency);
  real t;
  longint whole;
  real frac;
  t = $itor(cycle) - 1.0 - latency;
  whole = longint'($floor(t));
  frac = t - $itor(whole);
  return (1.0 - frac) * rng_up_ring[whole%RNG_UP_RING] +
      frac * rng_up_ring[(whole+1)%RNG_UP_RING];
endfunction

// COUNT counts the regenerator's chip ends, which reach rng_data RBX_RGEN_LAT clocks and dac_data
// RBX_DLMOD_LAT clocks later, so an uplink chip end at adc_data is counted about the nominal
// delay less those two after it.
function automatic real rng_count_latency(input real path_ns);
  return rng_nominal_clocks - RBX_DLMOD_LAT - RBX_RGEN_LAT + path_ns / RNG_CLOCK_NS;
endfunction

// COUNT_LO read at mid-chip of the uplink code delayed by the count latency, so that any latency
// within a quarter chip of it gives the same count. Returns the uplink chips up to the read.
task automatic rng_count_read(input real latency, output logic [31:0] count,
                              output longint chips);
  real phase_first;
  real phase_last;
  longint unsigned start;
  forever begin
    @(posedge clk);
    phase_first = rng_up_delayed(latency);
    if (phase_first - $floor(phase_first) >= 0.4 && phase_first - $floor(phase_first) < 0.5)
      break;
  end
  start = cycle;
  stat_read(RBX_BLK_RGEN, RBX_RGEN_S_COUNT_LO, count);
  phase_last = rng_up_delayed(latency);
  check($floor(phase_first) == $floor(phase_last) && phase_last - $floor(phase_last) <= 0.75,
        $sformatf("COUNT_LO read within a quarter chip of mid-chip (%0d clocks)", cycle - start));
  chips = longint'($floor(phase_first));
endtask

task automatic rng_count_check(input logic [31:0] count_before, input longint chips_before,
                               input logic [31:0] count_after, input longint chips_after,
                               input string what);
  logic [31:0] regenerated;
  regenerated = count_after - count_before;
  $display("RESULT %s %s: %0d chips regenerated (RGEN COUNT), %0d sent by the uplink", test_name,
           what, regenerated, chips_after - chips_before);
  check(longint'(regenerated) == chips_after - chips_before, $sformatf(
        "%s: %0d chips regenerated against %0d sent", what, regenerated,
        chips_after - chips_before));
endtask

// ---------------------------------------------------------------------
// Doppler and chip rate at a sub-clock path

// rng_delay_sub_<doppler>_<rate> takes the point of rng_delay_<doppler>_<rate>
function automatic bit rng_delay_sub_point(input string name);
  if (name.len() <= 14 || name.substr(0, 13) != "rng_delay_sub_") return 1'b0;
  return rng_delay_point({"rng_delay_", name.substr(14, name.len() - 1)});
endfunction

task automatic test_rng_delay_sub(input real doppler_hz, input real chip_rate);
  longint unsigned lock_clocks;
  real path_ns;
  real mean_ns;
  real spread_ns;
  real latency;
  logic [31:0] count_before;
  logic [31:0] count_after;
  longint chips_before;
  longint chips_after;
  rng_set_code(6, 2, 7, 11, 15, 19, 23, 2);
  rng_rate_settings(chip_rate);
  set_watchdog(
      1_400_000 + rng_code_lock_clocks() + rng_settle_clocks() +
               longint'(rng_record_clocks()) + 200_000);
  path_ns = RNG_SUB_PATH_CLOCKS * RNG_CLOCK_NS;
  u_gen.set_path(0, path_ns, 0.0);
  rng_start(doppler_hz, 999.0, 1'b1);
  rng_wait_code_lock(rng_code_lock_clocks(), lock_clocks);
  $display("code lock %0d clocks after carrier lock", lock_clocks);
  wait_clocks(rng_settle_clocks());
  clear_flags();

  latency = rng_count_latency(path_ns);
  rng_count_read(latency, count_before, chips_before);
  rng_measure_delay(rng_record_clocks(), RNG_SEGMENTS, mean_ns, spread_ns);
  rng_count_read(latency, count_after, chips_after);
  $display(
      "RESULT %s doppler %.0f Hz rate %.0f chip/s path %.3f ns: turnaround %.3f ns (%.3f ns against the nominal), standard error %.3f ns, spread %.3f ns over %0d segments",
      test_name, doppler_hz, chip_rate, path_ns, mean_ns - path_ns,
      mean_ns - path_ns - rng_nominal_clocks * RNG_CLOCK_NS, rng_measure_stderr_ns(), spread_ns,
      RNG_SEGMENTS);
  rng_count_check(count_before, chips_before, count_after, chips_after, "over the recording");
  rng_check_locked("after the measurement");
  rng_check_nominal(mean_ns - path_ns, test_name);
endtask

// ---------------------------------------------------------------------
// SFDR with ranging

localparam real RNG_SFDR_DOPPLER_HZ = 50.0e3;

// The downlink carries the range clock alone at 2 Mchip/s, so the ranging spectrum is a set of
// lines at the carrier plus every multiple of half the chip rate (the range clock), folded into
// DC to fs/2. The longer composite code would fill the band with a continuum far above 75 dBc.
// Every one of those lines is masked with SFDR_GUARD_BINS either side, as the carrier and the
// telemetry lines are in sfdr_tm, and the spurs are the largest of all other bins. The edge
// error of the regenerator that repeats with the code lands on these lines and is not a spur.
task automatic test_sfdr_ranging();
  longint unsigned lock_clocks;
  real expected[$];
  real sfdr;
  real carrier_hz;
  real spur_hz;
  real carrier_expect;
  real line_hz;
  real power;
  real power_expect;
  rng_set_code(1, 2, 0, 0, 0, 0, 0, 1);
  rng_rate_settings(2.0e6);
  set_watchdog(1_400_000 + rng_code_lock_clocks() + rng_settle_clocks() + 200_000);
  rng_start(RNG_SFDR_DOPPLER_HZ, 999.0, 1'b1);
  rng_wait_code_lock(rng_code_lock_clocks(), lock_clocks);
  $display("code lock %0d clocks after carrier lock", lock_clocks);
  wait_clocks(rng_settle_clocks());
  clear_flags();

  carrier_expect = FS_HZ / 4.0 + RNG_SFDR_DOPPLER_HZ * RNG_M / RNG_N;
  line_hz = rng_chip_rate * (1.0 + RNG_SFDR_DOPPLER_HZ / RNG_RF_HZ) / 2.0;
  for (int k = -$rtoi(FS_HZ / line_hz) - 1; k <= $rtoi(FS_HZ / line_hz) + 1; k++) begin
    real f;
    if (k == 0) continue;
    f = carrier_expect + k * line_hz;
    f = f - FS_HZ * $floor(f / FS_HZ);
    if (f > FS_HZ / 2.0) f = FS_HZ - f;
    expected.push_back(f);
  end
  for (int run = 0; run < 2; run++) begin
    u_dac.measure_sfdr(SFDR_POINTS, FS_HZ, expected, SFDR_GUARD_BINS, sfdr, carrier_hz, spur_hz);
    $display(
        "RESULT %s SFDR with ranging at 2 Mchip/s: %.1f dBc, carrier at %.0f Hz, largest spur at %.0f Hz (%0d points, %0d lines masked)",
        test_name, sfdr, carrier_hz, spur_hz, SFDR_POINTS, expected.size());
    check(sfdr >= SFDR_MIN_DBC, $sformatf("SFDR %.1f dBc below %.0f", sfdr, SFDR_MIN_DBC));
    check(
        carrier_hz - carrier_expect < 2.0 * FS_HZ / SFDR_POINTS &&
              carrier_expect - carrier_hz < 2.0 * FS_HZ / SFDR_POINTS,
        $sformatf("carrier at %.0f Hz, expected %.0f Hz", carrier_hz, carrier_expect));
  end

  // The ranging really is on. The monitor's boxcars smooth each edge, so the bound is loose.
  rng_downlink_power(SFDR_POINTS, power);
  power_expect = RNG_DOWN_INDEX * RNG_DOWN_INDEX * rng_code_variance();
  $display("downlink ranging power %.4f rad^2, %.4f rad^2 for the index and code", power,
           power_expect);
  check(power > 0.5 * power_expect && power < 1.1 * power_expect, $sformatf(
        "downlink ranging power %.4f rad^2 against %.4f rad^2", power, power_expect));
  rng_check_locked("after the spectrum");
endtask
