// transp_probe_*: code delay at each step of the transparent turnaround, from one recording
//
// The uplink code phase, the angle of the wipe-off output, the 8 Msps phase, the FIR output, the
// interpolator output (rng_data) and the demodulated downlink are recorded on the same clocks and
// each is correlated against the uplink code as the delay tests do. The 8 Msps probes are held
// between their strobes, which adds 3.5 clocks to their delay. About 1.0 M clocks.

localparam int TRANSP_PROBES = 5;
localparam int TRANSP_PROBE_WO = 0;
localparam int TRANSP_PROBE_PHASE = 1;
localparam int TRANSP_PROBE_FIR = 2;
localparam int TRANSP_PROBE_RNG = 3;
localparam int TRANSP_PROBE_DAC = 4;
localparam string TRANSP_PROBE_NAME[TRANSP_PROBES] = '{
    "wipe-off",
    "phase",
    "FIR",
    "interpolator",
    "DAC"
};

bit transp_probe_on = 1'b0;
int transp_probe_len = 0;
int transp_probe_fill = 0;
real transp_probe_up[];
real transp_probe_value[TRANSP_PROBES][];
real transp_probe_held[TRANSP_PROBES];
real transp_probe_xnco_hist[RNG_XNCO_LAG+1];
real transp_probe_xnco_unwrapped = 0.0;
real transp_probe_xnco_last = 0.0;

// Every value is read at a rising edge, as the delay recording reads its own.
always @(posedge clk) begin
  real now;
  real step;
  now  = $isunknown(u_dut.xnco_phase) ? 0.0 : $itor(u_dut.xnco_phase) / (2.0 ** RBX_NCO_W);
  step = now - transp_probe_xnco_last;
  step = step - $floor(step + 0.5);
  transp_probe_xnco_unwrapped += step;
  transp_probe_xnco_last = now;
  for (int k = RNG_XNCO_LAG; k > 0; k--) transp_probe_xnco_hist[k] = transp_probe_xnco_hist[k-1];
  transp_probe_xnco_hist[0] = transp_probe_xnco_unwrapped;

  if (u_dut.wo_valid === 1'b1)
    transp_probe_held[TRANSP_PROBE_WO] =
        $atan2($itor($signed(u_dut.wo_q)), $itor($signed(u_dut.wo_i))) / TWO_PI;
  if (u_dut.g_rgen.u_rgen.g_transp.u_transp.phase_valid === 1'b1)
    transp_probe_held[TRANSP_PROBE_PHASE] =
        $itor($signed(u_dut.g_rgen.u_rgen.g_transp.u_transp.phase)) / 65536.0;
  if (u_dut.g_rgen.u_rgen.g_transp.u_transp.tr_acc_done_q === 1'b1)
    transp_probe_held[TRANSP_PROBE_FIR] =
        $itor(u_dut.g_rgen.u_rgen.g_transp.u_transp.tr_fir) / 262144.0;
  transp_probe_held[TRANSP_PROBE_RNG] = $itor($signed(u_dut.rng_data)) / 2048.0;
  transp_probe_held[TRANSP_PROBE_DAC] = u_dac.phase_cycles - transp_probe_xnco_hist[RNG_XNCO_LAG];

  if (transp_probe_on && transp_probe_fill < transp_probe_len) begin
    transp_probe_up[transp_probe_fill] = code_phase;
    for (int p = 0; p < TRANSP_PROBES; p++)
    transp_probe_value[p][transp_probe_fill] = transp_probe_held[p];
    transp_probe_fill++;
    if (transp_probe_fill == transp_probe_len) transp_probe_on = 1'b0;
  end
end

task automatic transp_probe_record(input int clocks);
  transp_probe_up = new[clocks];
  foreach (transp_probe_value[p]) transp_probe_value[p] = new[clocks];
  transp_probe_len = clocks;
  transp_probe_fill = 0;
  transp_probe_on = 1'b1;
  wait (!transp_probe_on);
endtask

// Delay of one probe in clocks from the ADC, by the steps of the delay measurement.
task automatic transp_probe_delay(input int probe, output real delay_clocks, output real spread_clocks);
  real chip_clocks;
  int step;
  int stride;
  real best;
  int best_lag;
  real corr;
  real total;
  real each[];
  real low;
  real high;
  rng_up = transp_probe_up;
  rng_dn = transp_probe_value[probe];
  rng_center();
  chip_clocks = FS_HZ / rng_chip_rate;
  step = $rtoi(chip_clocks / 8.0);
  if (step < 1) step = 1;
  stride = $rtoi(chip_clocks / 2.0) + 1;
  if (stride < step) stride = step;
  best = 0.0;
  best_lag = 0;
  for (int lag = 0; lag < RNG_LAG_MAX; lag += step) begin
    corr = 0.0;
    for (int n = RNG_LAG_MAX + RNG_LAG_MARGIN; n < rng_dn.size() - 1; n += stride)
    corr += rng_dn[n] * rng_up_value(n, lag);
    if (corr > best) begin
      best = corr;
      best_lag = lag;
    end
  end
  if (best <= 0.0) fail($sformatf("%s: no positive correlation", TRANSP_PROBE_NAME[probe]));
  rng_set_bounds(best_lag, TRANSP_SEGMENTS);
  rng_remove_offset(best_lag);
  rng_zero(best_lag - 0.5 * step, best_lag + 0.5 * step, chip_clocks / 4.0, TRANSP_SEGMENTS, total,
           each);
  rng_remove_offset(total);
  rng_zero(total - 0.5, total + 0.5, chip_clocks / 4.0, TRANSP_SEGMENTS, total, each);
  low  = 1.0e30;
  high = -1.0e30;
  foreach (each[s]) begin
    if (each[s] < low) low = each[s];
    if (each[s] > high) high = each[s];
  end
  delay_clocks  = total;
  spread_clocks = high - low;
  if (probe == TRANSP_PROBE_DAC) delay_clocks = delay_clocks - RNG_MONITOR_LAG;
endtask

// +TRANSP_ARRIVAL=<clocks> moves the uplink code by that many clocks after lock, so that a run at
// zero Doppler, where every chip edge sits at one phase of the sample grid, can take another phase.
task automatic test_transp_probe(input real doppler_hz, input real chip_rate);
  real arrival_clocks;
  real delay_clocks;
  real spread_clocks;
  rng_set_code(5, 7, 11, 15, 19, 23, 0, 1);
  rng_rate_settings(chip_rate);
  transp_loop_settings(chip_rate);
  set_watchdog(
      1_400_000 + transp_handover_clocks + transp_track_settle + TRANSP_SETTLE_CLOCKS + longint'(transp_record_clocks()) + 100_000);
  transp_start(doppler_hz, 1'b1, RNG_DOWN_INDEX);
  arrival_clocks = 0.0;
  if ($value$plusargs("TRANSP_ARRIVAL=%f", arrival_clocks)) begin
    @(negedge clk) u_gen.chip_phase = u_gen.chip_phase + arrival_clocks * chip_rate / FS_HZ;
    wait_clocks(TRANSP_SETTLE_CLOCKS);
  end
  transp_check_running("before the recording");
  transp_probe_record(transp_record_clocks());
  for (int p = 0; p < TRANSP_PROBES; p++) begin
    transp_probe_delay(p, delay_clocks, spread_clocks);
    $display("PROBE_RESULT %s doppler %.0f Hz arrival %.3f clocks %-12s delay %.4f clocks spread %.4f clocks",
             test_name, doppler_hz, arrival_clocks, TRANSP_PROBE_NAME[p], delay_clocks,
             spread_clocks);
  end
  transp_check_running("after the recording");
endtask

// Long delay measurement without a stored recording. The early-minus-late correlation is summed
// on the fly at two lags that bracket a coarse delay, per segment, so a record of many millions of
// clocks needs no memory. The uplink code phase is kept for the last TRANSP_LONG_HIST clocks.
localparam longint TRANSP_LONG_HIST = 4096;
localparam int TRANSP_LONG_SEGMENTS_MAX = 64;

bit transp_long_on = 1'b0;
longint transp_long_len = 0;
longint transp_long_fill = 0;
int transp_long_segments = 16;
real transp_long_lag[2];
real transp_long_half = 8.0;
real transp_long_up[TRANSP_LONG_HIST];
real transp_long_dn_sum;
real transp_long_el[2][TRANSP_LONG_SEGMENTS_MAX];
real transp_long_diff[2][TRANSP_LONG_SEGMENTS_MAX];
real transp_long_dn_seg[TRANSP_LONG_SEGMENTS_MAX];
real transp_long_count_seg[TRANSP_LONG_SEGMENTS_MAX];

function automatic real transp_long_phase(input longint n, input real t);
  longint whole;
  real low;
  real high;
  whole = longint'($floor(t));
  low = transp_long_up[int'(whole % TRANSP_LONG_HIST)];
  high = transp_long_up[int'((whole + 1) % TRANSP_LONG_HIST)];
  return low + (t - $itor(whole)) * (high - low);
endfunction

// uplink chip at clock n - lag averaged over one clock, as rng_up_value gives it
function automatic real transp_long_value(input longint n, input real lag);
  real phase_early;
  real phase_late;
  longint edge_index;
  real fraction;
  phase_early = transp_long_phase(n, $itor(n) - lag - 0.5);
  phase_late  = transp_long_phase(n, $itor(n) - lag + 0.5);
  edge_index  = longint'($floor(phase_late));
  if (longint'($floor(phase_early)) == edge_index) return $itor(rng_chip(edge_index));
  fraction = (phase_late - $itor(edge_index)) / (phase_late - phase_early);
  return fraction * rng_chip(edge_index) + (1.0 - fraction) * rng_chip(edge_index - 1);
endfunction

always @(posedge clk) begin
  real dn;
  real diff;
  int segment;
  longint n;
  if (transp_long_on && transp_long_fill < transp_long_len) begin
    n = transp_long_fill;
    transp_long_up[int'(n % TRANSP_LONG_HIST)] = code_phase;
    dn = u_dac.phase_cycles - transp_probe_xnco_hist[RNG_XNCO_LAG];
    if (n >= TRANSP_LONG_HIST) begin
      segment = int'((n - TRANSP_LONG_HIST) * transp_long_segments /
                     (transp_long_len - TRANSP_LONG_HIST));
      transp_long_dn_sum += dn;
      transp_long_dn_seg[segment] += dn;
      transp_long_count_seg[segment] += 1.0;
      for (int j = 0; j < 2; j++) begin
        diff = transp_long_value(n, transp_long_lag[j] + transp_long_half) -
            transp_long_value(n, transp_long_lag[j] - transp_long_half);
        transp_long_el[j][segment] += dn * diff;
        transp_long_diff[j][segment] += diff;
      end
    end
    transp_long_fill++;
    if (transp_long_fill == transp_long_len) transp_long_on = 1'b0;
  end
end

// Delay over a record of clocks, from a coarse delay known within a clock or two. Returns the mean,
// the standard error of the mean from the segment delays, and their spread (max - min).
task automatic transp_measure_delay_long(input longint clocks, input int segments,
                                         input real coarse_lag, output real mean_ns,
                                         output real sigma_ns, output real spread_ns);
  real offset;
  real e0;
  real e1;
  real total;
  real each[];
  real sum;
  real sum_sq;
  real low;
  real high;
  transp_long_segments = segments;
  transp_long_lag[0] = coarse_lag - 2.0;
  transp_long_lag[1] = coarse_lag + 2.0;
  transp_long_half = FS_HZ / rng_chip_rate / 4.0;
  transp_long_dn_sum = 0.0;
  for (int s = 0; s < TRANSP_LONG_SEGMENTS_MAX; s++) begin
    transp_long_dn_seg[s] = 0.0;
    transp_long_count_seg[s] = 0.0;
    for (int j = 0; j < 2; j++) begin
      transp_long_el[j][s] = 0.0;
      transp_long_diff[j][s] = 0.0;
    end
  end
  transp_long_len = clocks + TRANSP_LONG_HIST;
  transp_long_fill = 0;
  transp_long_on = 1'b1;
  wait (!transp_long_on);

  // the mean of the downlink is removed from every sum, as rng_center does
  offset = transp_long_dn_sum / $itor(clocks);
  e0 = 0.0;
  e1 = 0.0;
  each = new[segments];
  for (int s = 0; s < segments; s++) begin
    real s0;
    real s1;
    s0 = transp_long_el[0][s] - offset * transp_long_diff[0][s];
    s1 = transp_long_el[1][s] - offset * transp_long_diff[1][s];
    e0 += s0;
    e1 += s1;
    each[s] = transp_long_lag[0] - s0 * 4.0 / (s1 - s0);
  end
  total = transp_long_lag[0] - e0 * 4.0 / (e1 - e0);
  sum = 0.0;
  sum_sq = 0.0;
  low = 1.0e30;
  high = -1.0e30;
  foreach (each[s]) begin
    sum += each[s];
    sum_sq += each[s] * each[s];
    if (each[s] < low) low = each[s];
    if (each[s] > high) high = each[s];
  end
  mean_ns = (total - RNG_MONITOR_LAG) * RNG_CLOCK_NS;
  sigma_ns = $sqrt((sum_sq - sum * sum / segments) / (segments - 1) / segments) * RNG_CLOCK_NS;
  spread_ns = (high - low) * RNG_CLOCK_NS;
endtask

// transp_long_<doppler>_<rate>: the delay over a record of 0.5 s (32 M clocks, 50000 chips at
// 100 kchip/s), +TRANSP_LONG_CLOCKS=<clocks> to change it. transp_short_<doppler>_<rate>: the same
// over 2 M clocks (3125 chips at 100 kchip/s), held to TRANSP_SHORT_BOUND_NS, which is the target
// plus three standard errors of that length (2.4 ns from its segments).
localparam longint TRANSP_LONG_CLOCKS = 32_000_000;
localparam longint TRANSP_SHORT_CLOCKS = 2_000_000;
localparam real TRANSP_SHORT_BOUND_NS = 9.0;
localparam int TRANSP_LONG_SEGMENTS = 32;

function automatic bit transp_long_point(input string name);
  if (name.len() < 13 || name.substr(0, 11) != "transp_long_") return 1'b0;
  return transp_delay_point({"transp_delay_", name.substr(12, name.len() - 1)});
endfunction

function automatic bit transp_short_point(input string name);
  if (name.len() < 14 || name.substr(0, 12) != "transp_short_") return 1'b0;
  return transp_delay_point({"transp_delay_", name.substr(13, name.len() - 1)});
endfunction

task automatic test_transp_delay_long(input real doppler_hz, input real chip_rate,
                                      input longint clocks, input real bound_ns);
  real coarse_ns;
  real spread_ns;
  real mean_ns;
  real sigma_ns;
  rng_set_code(5, 7, 11, 15, 19, 23, 0, 1);
  rng_rate_settings(chip_rate);
  transp_loop_settings(chip_rate);
  void'($value$plusargs("TRANSP_LONG_CLOCKS=%d", clocks));
  set_watchdog(
      1_400_000 + transp_handover_clocks + transp_track_settle + TRANSP_SETTLE_CLOCKS + longint'(transp_record_clocks()) +
               clocks + 200_000);
  transp_start(doppler_hz, 1'b1, RNG_DOWN_INDEX);
  transp_check_running("before the measurement");
  rng_measure_delay(transp_record_clocks(), TRANSP_SEGMENTS, coarse_ns, spread_ns);
  transp_measure_delay_long(clocks, TRANSP_LONG_SEGMENTS, coarse_ns / RNG_CLOCK_NS + RNG_MONITOR_LAG,
                            mean_ns, sigma_ns, spread_ns);
  $display(
      "RNG_RESULT %s doppler %.0f Hz, %.0f chip/s, PN code over %0d clocks (%.0f chips): delay %.3f ns (%.3f clocks), nominal %.3f ns, standard error %.3f ns, %0d segments spread %.3f ns",
      test_name, doppler_hz, chip_rate, clocks, clocks * chip_rate / FS_HZ, mean_ns,
      mean_ns / RNG_CLOCK_NS, rng_nominal_clocks * RNG_CLOCK_NS, sigma_ns, TRANSP_LONG_SEGMENTS,
      spread_ns);
  check(mean_ns - rng_nominal_clocks * RNG_CLOCK_NS <= bound_ns &&
            rng_nominal_clocks * RNG_CLOCK_NS - mean_ns <= bound_ns,
        $sformatf("delay %.3f ns within %.1f ns of the nominal %.3f ns", mean_ns, bound_ns,
                  rng_nominal_clocks * RNG_CLOCK_NS));
  transp_check_running("after the measurement");
endtask

// transp_arrival_sweep: at zero Doppler and 2 Mchip/s every chip edge keeps one phase against the
// 8 Msps samples, so the code is stepped by one clock eight times to cover a whole sample. About
// 2.6 M clocks. transp_arrival_sweep_100k does the same at 100 kchip/s with the 100 Hz tracking
// set, where the loop's phase wander needs the long measurement, 2 M clocks a step (about 21 M
// clocks in all).
localparam int TRANSP_SWEEP_STEPS = 8;
localparam longint TRANSP_SWEEP_LONG_CLOCKS = 2_000_000;

task automatic test_transp_arrival_sweep(input real chip_rate);
  real delay_ns[TRANSP_SWEEP_STEPS];
  real mean;
  real low;
  real high;
  real coarse_ns;
  real spread_ns;
  real sigma_ns;
  bit  long_record;
  long_record = chip_rate < 300.0e3;
  rng_set_code(5, 7, 11, 15, 19, 23, 0, 1);
  rng_rate_settings(chip_rate);
  transp_loop_settings(chip_rate);
  set_watchdog(
      1_400_000 + transp_handover_clocks + transp_track_settle + longint'(transp_record_clocks()) +
               TRANSP_SWEEP_STEPS * (TRANSP_SETTLE_CLOCKS + longint'(transp_record_clocks()) +
               (long_record ? TRANSP_SWEEP_LONG_CLOCKS + TRANSP_LONG_HIST : 0)) + 100_000);
  transp_start(0.0, 1'b1, RNG_DOWN_INDEX);
  transp_check_running("before the sweep");
  if (long_record) rng_measure_delay(transp_record_clocks(), TRANSP_SEGMENTS, coarse_ns, spread_ns);
  mean = 0.0;
  low  = 1.0e30;
  high = -1.0e30;
  for (int step = 0; step < TRANSP_SWEEP_STEPS; step++) begin
    if (step > 0) begin
      @(negedge clk) u_gen.chip_phase = u_gen.chip_phase + rng_chip_rate / FS_HZ;
      wait_clocks(TRANSP_SETTLE_CLOCKS);
    end
    if (long_record) begin
      transp_measure_delay_long(TRANSP_SWEEP_LONG_CLOCKS, TRANSP_LONG_SEGMENTS,
                                coarse_ns / RNG_CLOCK_NS + RNG_MONITOR_LAG, delay_ns[step],
                                sigma_ns, spread_ns);
      $display(
          "RNG_RESULT %s arrival +%0d clocks: delay %.3f ns (%.3f clocks), nominal %.3f ns, standard error %.3f ns",
          test_name, step, delay_ns[step], delay_ns[step] / RNG_CLOCK_NS,
          rng_nominal_clocks * RNG_CLOCK_NS, sigma_ns);
      rng_check_nominal(delay_ns[step], $sformatf("arrival +%0d clocks", step));
    end else begin
      transp_measure_delay(0.0, $sformatf("arrival +%0d clocks", step), delay_ns[step]);
    end
    mean += delay_ns[step] / TRANSP_SWEEP_STEPS;
    if (delay_ns[step] < low) low = delay_ns[step];
    if (delay_ns[step] > high) high = delay_ns[step];
  end
  $display(
      "RNG_RESULT %s delay %.3f to %.3f ns over one sample of arrival phase (%.3f ns), mean %.3f ns against the nominal %.3f ns",
      test_name, low, high, high - low, mean, rng_nominal_clocks * RNG_CLOCK_NS);
  transp_check_running("after the sweep");
endtask
