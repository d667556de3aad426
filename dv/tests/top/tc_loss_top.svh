// tc_loss_top, tc_loss_top_ch1: telecommand Eb/N0 loss against ideal coherent BPSK at 32 kbit/s
// on 64 kHz on channel 0 or 1, all loops closed, through the ADC, the DDC and the AGC. Measured
// at 7.29 dB, where ideal BPSK gives 5.31e-4, so a loss of at most 0.5 dB is a BER of at most
// 1e-3. TC_LOSS_BITS bits are counted (default 100,000, 3.1 s) from 5 / B_L of the DTTL after bit
// lock, about 2.2e8 clocks in all.

localparam real TC_LOSS_EBN0_DB = 7.29;
localparam real TC_LOSS_RATE = 32.0e3;
localparam real TC_LOSS_SC_HZ = 64.0e3;
localparam real TC_LOSS_OFFSET_HZ = 25.0e3;
localparam real TC_LOSS_RATE_HZ_S = 10.0e3;
localparam int TC_LOSS_BITS = 100_000;
localparam real TC_LOSS_TARGET = 1.0e-3;

// ---------------------------------------------------------------------
// ideal coherent detector on the IF samples of the generator

// It derotates each 64 MHz IF sample by the fs/4 mixer and the true carrier phase and correlates
// the quadrature part with the true subcarrier fundamental over the true bit. It sees the same
// noise as the measured channel's ADC, before the VGA, so it is the optimum detector for the DUT's
// own input. The generator advances its subcarrier and bit state after computing each sample, so a
// sample belongs to the state seen at the falling edge before it.
bit tc_ideal_on = 1'b0;
bit tc_ideal_primed = 1'b0;
longint tc_ideal_bit = -1;
bit tc_ideal_whole = 1'b0;
real tc_ideal_sum = 0.0;
real tc_ideal_sc_last = 0.0;
longint tc_ideal_count_last = 0;
bit tc_ideal_wrong[longint];
real tc_ideal_soft_sum = 0.0;
real tc_ideal_soft_sq = 0.0;
int tc_ideal_decided = 0;

always @(negedge clk) begin
  real rotated_q;
  real carrier;
  real sample;
  longint index;
  if (tc_ideal_on) begin
    if (tc_ideal_primed) begin
      index   = u_gen.clock_index - 1;
      if (fig_channel == 0) begin
        carrier = TWO_PI * (carrier_phase - $floor(carrier_phase));
        sample  = if_sample;
      end else begin
        carrier = TWO_PI * (carrier_phase1 - $floor(carrier_phase1));
        sample  = if_sample1;
      end
      case (index % 4)
        0: rotated_q = -2.0 * sample * $sin(carrier);
        1: rotated_q = -2.0 * sample * $cos(carrier);
        2: rotated_q = 2.0 * sample * $sin(carrier);
        default: rotated_q = 2.0 * sample * $cos(carrier);
      endcase
      if (tc_ideal_count_last != tc_ideal_bit) begin
        if (tc_ideal_whole) begin
          bit  wrong;
          real signed_soft;
          wrong = (tc_ideal_sum > 0.0) != u_gen.tc_sent[tc_ideal_bit];
          tc_ideal_wrong[tc_ideal_bit] = wrong;
          signed_soft = u_gen.tc_sent[tc_ideal_bit] ? tc_ideal_sum : -tc_ideal_sum;
          tc_ideal_soft_sum += signed_soft;
          tc_ideal_soft_sq += signed_soft * signed_soft;
          tc_ideal_decided++;
        end
        tc_ideal_whole = (tc_ideal_bit >= 0);
        tc_ideal_bit   = tc_ideal_count_last;
        tc_ideal_sum   = 0.0;
      end
      tc_ideal_sum += rotated_q * $sin(TWO_PI * tc_ideal_sc_last);
    end
    tc_ideal_primed = 1'b1;
  end
  tc_ideal_sc_last = u_gen.sc_phase;
  tc_ideal_count_last = u_gen.bit_count;
end

// ---------------------------------------------------------------------
// statistics, as in the telecommand bench

// erfc with fractional error below 1.2e-7 (Chebyshev fit)
function automatic real tc_loss_erfc(input real x);
  real z;
  real t;
  real r;
  z = (x < 0.0) ? -x : x;
  t = 1.0 / (1.0 + 0.5 * z);
  r = t * $exp(-z * z - 1.26551223 + t * (1.00002368 + t * (0.37409196 + t * (0.09678418 +
      t * (-0.18628806 + t * (0.27886807 + t * (-1.13520398 + t * (1.48851587 +
      t * (-0.82215223 + t * 0.17087277)))))))));
  return (x >= 0.0) ? r : 2.0 - r;
endfunction

function automatic real tc_loss_bpsk_ber(input real ebn0_db);
  return 0.5 * tc_loss_erfc($sqrt($pow(10.0, ebn0_db / 10.0)));
endfunction

// Eb/N0 (dB) at which ideal BPSK has this BER, by bisection
function automatic real tc_loss_bpsk_ebn0(input real ber);
  real low;
  real high;
  real mid;
  low  = -10.0;
  high = 20.0;
  for (int n = 0; n < 60; n++) begin
    mid = 0.5 * (low + high);
    if (tc_loss_bpsk_ber(mid) > ber) low = mid;
    else high = mid;
  end
  return 0.5 * (low + high);
endfunction

function automatic real tc_loss_db(input real ber);
  if (ber <= 0.0) return -99.0;
  return TC_LOSS_EBN0_DB - tc_loss_bpsk_ebn0(ber);
endfunction

// P(X <= k) for a Poisson mean
function automatic real tc_loss_poisson_cdf(input int k, input real mean);
  real log_term;
  real sum;
  if (mean <= 0.0) return 1.0;
  log_term = -mean;
  sum = $exp(log_term);
  for (int i = 1; i <= k; i++) begin
    log_term += $ln(mean) - $ln($itor(i));
    sum += $exp(log_term);
  end
  return (sum > 1.0) ? 1.0 : sum;
endfunction

// Poisson mean at which P(X <= k) = p (upper bounds), or P(X >= k) = p (lower bounds)
function automatic real tc_loss_poisson_bound(input int k, input real p, input bit upper);
  real low;
  real high;
  real mid;
  real tail;
  if (!upper && k == 0) return 0.0;
  low  = 0.0;
  high = 10.0 * k + 20.0;
  for (int n = 0; n < 80; n++) begin
    mid  = 0.5 * (low + high);
    tail = upper ? tc_loss_poisson_cdf(k, mid) : 1.0 - tc_loss_poisson_cdf(k - 1, mid);
    if (upper ? (tail > p) : (tail < p)) low = mid;
    else high = mid;
  end
  return 0.5 * (low + high);
endfunction

// ---------------------------------------------------------------------
// decoder of the measured channel

task automatic tc_loss_sink_up(input real bit_clocks);
  if (fig_channel == 0) begin
    u_tc.set_bit_period(bit_clocks);
    u_tc.set_ready_percent(100);
    u_tc.content_check = 1'b1;
  end else begin
    u_tc1.set_bit_period(bit_clocks);
    u_tc1.set_ready_percent(100);
    u_tc1.content_check = 1'b1;
  end
endtask

task automatic tc_loss_serial(output bit bits[$], output int refs[$], output bit invert);
  if (fig_channel == 0) begin
    bits = u_tc.serial_bits;
    refs = u_tc.serial_ref;
    invert = u_tc.serial_invert;
  end else begin
    bits = u_tc1.serial_bits;
    refs = u_tc1.serial_ref;
    invert = u_tc1.serial_invert;
  end
endtask

task automatic tc_loss_wait_lock1(input longint unsigned max_clocks,
                                  output longint unsigned clocks);
  longint unsigned start;
  start = cycle;
  while (tc1_lock !== 1'b1) begin
    wait_clocks(16);
    if (cycle - start > max_clocks) fail($sformatf("no bit lock on channel 1 within %0d clocks",
                                                   max_clocks));
  end
  clocks = cycle - start;
endtask

// ---------------------------------------------------------------------

task automatic test_tc_loss_top(input int channel);
  real amp;
  real cn0;
  real gain;
  real bit_clocks;
  real offset_now;
  real theory;
  real n;
  real paired_ber;
  real paired_upper;
  real plain_low;
  real plain_high;
  real ideal_low;
  real ideal_high;
  real ideal_mean;
  real ideal_var;
  int bits;
  int counted;
  int dut_errors;
  int ideal_errors;
  int dut_only;
  int ideal_only;
  int missing;
  int unsigned locks;
  int unsigned timing;
  longint first_counted;
  longint last_counted;
  longint unsigned clocks;
  longint unsigned start;
  longint unsigned lock_max;
  cpll_setup_t carrier;
  tcd_setup_t tc;
  logic [31:0] events;
  bit dut_wrong[longint];
  bit serial_bits[$];
  int serial_ref[$];
  bit serial_invert;

  bits = TC_LOSS_BITS;
  void'($value$plusargs("TC_LOSS_BITS=%d", bits));
  bit_clocks = u_ref.tc_bit_clocks(TC_LOSS_RATE);
  tc = tc_lock_setup(TC_LOSS_SC_HZ, TC_LOSS_RATE);
  lock_max = 64'(TC_LOCK_MAX_BL / tc.dttl_bl_hz * FS_HZ);
  set_watchdog(64'(6_000_000.0 + $itor(lock_max
               ) + (5.0 / tc.dttl_bl_hz + 1.0e-3) * FS_HZ + 1.1 * $itor(bits) * bit_clocks));
  start_up();
  fig_select(channel);
  u_gen.set_seed(61);

  cn0 = u_ref.tc_cn0_for_ebn0(TC_LOSS_EBN0_DB, TC_INDEX_RAD, TC_LOSS_RATE);
  tc_uplink(TC_LOSS_OFFSET_HZ, TC_LOSS_RATE_HZ_S, cn0, TC_LOSS_SC_HZ, TC_LOSS_RATE, 0, amp);
  start = cycle;
  fig_agc_up(gain);

  // Carrier loop preset near the carrier on its ramp. The amplitude filter and the floor are
  // those of the telecommand bench, a time constant near 4 ms and half the residual carrier after
  // the AGC gain.
  offset_now = TC_LOSS_OFFSET_HZ + TC_LOSS_RATE_HZ_S * $itor(cycle - start) / FS_HZ;
  carrier = tc_cpll_setup(offset_now + 100.0, amp * gain);
  carrier.amp_shift = 15 - carrier.track_d;
  carrier.amp_floor = 2 * carrier.amp_floor;
  cpll_write(carrier);
  commit(1 << RBX_GRP_CPLL, 2000);
  fig_wait_lock(TC_CARRIER_LOCK_MAX, clocks);
  $display("carrier lock after %0d clocks", clocks);

  tcd_write(tc, 1'b1);
  tc_loss_sink_up(bit_clocks);
  commit(1 << RBX_GRP_TCD, 2000);
  if (channel == 0) begin
    tc_serial_base = u_tc.serial_bits.size();
    tc_wait_bit_lock(lock_max, clocks);
  end else begin
    tc_loss_wait_lock1(lock_max, clocks);
  end
  $display("bit lock %0d clocks (%.1f bits) after enable", clocks, $itor(clocks) / bit_clocks);
  tc_lock_watch = channel == 0;
  tc_lock_watch1 = channel == 1;

  // count from five DTTL time constants after bit lock, like the bench
  wait_clocks(64'(5.0 / tc.dttl_bl_hz * FS_HZ));
  tc_ideal_on   = 1'b1;
  first_counted = u_gen.bit_count + 2;
  last_counted  = first_counted + bits - 1;
  $display("counting bits %0d to %0d from clock %0d", first_counted, last_counted, cycle);
  while (u_gen.bit_count <= last_counted + 1) wait_clocks(longint'(64.0 * bit_clocks));
  tc_ideal_on = 1'b0;

  // the DUT's bits of the counted range, once they are all through the serial output
  start = cycle;
  forever begin
    int last_ref;
    tc_loss_serial(serial_bits, serial_ref, serial_invert);
    last_ref = -1;
    for (int k = serial_bits.size() - 1; k >= 0 && last_ref < 0; k--) last_ref = serial_ref[k];
    if (last_ref >= last_counted) break;
    if (cycle - start > 64'(16.0 * bit_clocks)) begin
      tc_status_report();
      fail($sformatf("serial output not aligned or not through bit %0d", last_counted));
    end
    wait_clocks(longint'(bit_clocks));
  end
  tc_lock_watch = 1'b0;
  tc_lock_watch1 = 1'b0;
  for (int k = 0; k < serial_bits.size(); k++) begin
    int index;
    index = serial_ref[k];
    if (index >= first_counted && index <= last_counted)
      dut_wrong[index] = serial_bits[k] != (u_gen.tc_sent[index] ^ serial_invert);
  end

  // plain counts and the paired estimate over the bits that both decided
  counted = 0;
  missing = 0;
  dut_errors = 0;
  ideal_errors = 0;
  dut_only = 0;
  ideal_only = 0;
  for (longint index = first_counted; index <= last_counted; index++) begin
    if (!dut_wrong.exists(index) || !tc_ideal_wrong.exists(index)) begin
      missing++;
      continue;
    end
    counted++;
    if (dut_wrong[index]) dut_errors++;
    if (tc_ideal_wrong[index]) ideal_errors++;
    if (dut_wrong[index] && !tc_ideal_wrong[index]) dut_only++;
    if (tc_ideal_wrong[index] && !dut_wrong[index]) ideal_only++;
  end
  n = $itor(counted);
  theory = tc_loss_bpsk_ber(TC_LOSS_EBN0_DB);
  paired_ber = theory + (dut_only - ideal_only) / n;
  paired_upper = theory + tc_loss_poisson_bound(dut_only, 0.05, 1'b1) / n;
  plain_low = tc_loss_poisson_bound(dut_errors, 0.025, 1'b0) / n;
  plain_high = tc_loss_poisson_bound(dut_errors, 0.025, 1'b1) / n;
  ideal_low = tc_loss_poisson_bound(ideal_errors, 0.0005, 1'b0) / n;
  ideal_high = tc_loss_poisson_bound(ideal_errors, 0.0005, 1'b1) / n;
  ideal_mean = tc_ideal_soft_sum / tc_ideal_decided;
  ideal_var = tc_ideal_soft_sq / tc_ideal_decided - ideal_mean * ideal_mean;

  $display(
      "ideal detector: %0d errors in %0d bits, theory %.1f, 99.9%% interval of its BER %.3e to %.3e, soft Eb/N0 %.3f dB",
      ideal_errors, counted, theory * n, ideal_low, ideal_high, 10.0 * $log10
      (ideal_mean * ideal_mean / ideal_var / 2.0));
  $display(
      "TC_LOSS_RESULT plain channel=%0d rate=%0.0f ebn0_db=%.3f bits=%0d errors=%0d ber=%.3e ber95=[%.3e,%.3e] loss_db=%.3f loss95=[%.3f,%.3f]",
      channel, TC_LOSS_RATE, TC_LOSS_EBN0_DB, counted, dut_errors, dut_errors / n, plain_low, plain_high,
      tc_loss_db(dut_errors / n), tc_loss_db(plain_low), tc_loss_db(plain_high));
  $display(
      "TC_LOSS_RESULT paired channel=%0d rate=%0.0f ebn0_db=%.3f bits=%0d dut_only=%0d ideal_only=%0d ber=%.3e upper95=%.3e loss_db=%.3f loss_upper95=%.3f",
      channel, TC_LOSS_RATE, TC_LOSS_EBN0_DB, counted, dut_only, ideal_only, paired_ber, paired_upper,
      tc_loss_db(paired_ber), tc_loss_db(paired_upper));

  check(missing == 0, $sformatf("%0d bits of the counted range not decided by both", missing));
  check(theory >= ideal_low && theory <= ideal_high,
        "ideal detector's count within the 99.9% Poisson interval of theory");
  check(paired_upper <= TC_LOSS_TARGET, $sformatf(
        "one-sided 95%% bound of the BER %.3e against %.1e", paired_upper, TC_LOSS_TARGET));
  check(tc_lock_drops == 0 && tc_lock_drops1 == 0, "bit lock held");
  check(fig_locked(), "carrier lock held");
  locks = (channel == 0) ? u_tc.lock_count : u_tc1.lock_count;
  check(locks == 1, $sformatf("%0d bit locks seen by the decoder", locks));
  stat_read(RBX_BLK_TCD, RBX_TCD_S_EVENTS, events);
  check(events[15:8] == 8'd0, $sformatf("EVENTS 0x%08h: no loss of bit lock", events));
  timing = (channel == 0) ? u_tc.timing_errors : u_tc1.timing_errors;
  check(timing == 0, "tc_bit stable around every tc_clk edge");
endtask
