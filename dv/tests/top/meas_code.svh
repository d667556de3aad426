// meas_code_*: PPS snapshots of the code in code lock, regenerative build. About 0.57 M clocks.

localparam real MEAS_CODE_TOL_NS = 2.0;

// generator code at a fractional tag, linear between clocks
function automatic real meas_code_at(input real tag);
  longint whole;
  real low;
  real high;
  whole = longint'($floor(tag));
  low = meas_code_hist[meas_slot(whole)];
  high = meas_code_hist[meas_slot(whole + 1)];
  return low + (tag - $itor(whole)) * (high - low);
endfunction

// x wrapped into [-length/2, length/2)
function automatic real meas_wrap(input real x, input int length);
  return x - length * $floor(x / length + 0.5);
endfunction

// The code fields against the generator's code at the ADC, one DLL delay before the latch clock.
// Each component phase plus the chip fraction must sit within the tolerance of the generator's
// chip index modulo the component length.
task automatic meas_check_code(input meas_words_t words, input string what, output real dll_chips);
  longint tag;
  real delay;
  real expected;
  real frac;
  real tol_chips;
  tag = meas_words_tag(words);
  delay = u_ref.meas_code_delay_clocks(rng_nominal_clocks);
  expected = meas_code_at($itor(tag) - delay);
  frac = $itor(words.word[RBX_MEAS_S_CHIP_FRAC]) / (2.0 ** 32);
  tol_chips = MEAS_CODE_TOL_NS * 1.0e-9 * rng_chip_rate;
  dll_chips = $itor(meas_words_chips(words)) + frac;
  for (int k = 0; k < rng_ncomp; k++) begin
    real diff;
    diff = meas_wrap($itor(meas_words_component(words, k)) + frac - expected, rng_len[k]);
    if (k == 0)
      $display("%s: component 0 at %.4f chip from the generator, %.3f ns (code delay %.2f clocks)",
               what, diff, diff / rng_chip_rate * 1.0e9, delay);
    check(diff < tol_chips && -diff < tol_chips, $sformatf(
          "%s: component %0d phase %0d + %.5f, generator %.5f mod %0d (%.3f ns off)", what, k,
          meas_words_component(words, k), frac, expected, rng_len[k], diff / rng_chip_rate * 1.0e9));
  end
endtask

task automatic test_meas_code(input real doppler_hz);
  meas_words_t words[3];
  real dll_chips[3];
  longint unsigned lock_clocks;
  rng_set_code(6, 2, 7, 11, 15, 19, 23, 2);
  rng_rate_settings(2.0e6);
  set_watchdog(3_000_000);
  rng_start(doppler_hz, 999.0, 1'b1);
  rng_wait_code_lock(longint'(4.0 * rng_window * FS_HZ / rng_chip_rate) + 200_000, lock_clocks);
  wait_clocks(longint'(10.0 / rng_wn * FS_HZ));

  meas_enable(1'b1, 1'b1, 1'b0);
  meas_pps_start(517.9);
  for (int k = 0; k < 3; k++) begin
    string what;
    what = $sformatf("code snapshot %0d", k);
    meas_wait_latch(MEAS_PPS_CLOCKS + 2000, what);
    meas_read_check(what, words[k]);
    meas_check_code(words[k], what, dll_chips[k]);
    if (k > 0) begin
      real expected;
      real seen;
      expected = meas_code_at($itor(meas_words_tag(words[k])) - u_ref.meas_code_delay_clocks(
                              rng_nominal_clocks)) -
          meas_code_at($itor(meas_words_tag(words[k-1])) - u_ref.meas_code_delay_clocks(
                       rng_nominal_clocks));
      seen = dll_chips[k] - dll_chips[k-1];
      check(seen - expected < 2.0 * MEAS_CODE_TOL_NS * 1.0e-9 * rng_chip_rate &&
                expected - seen < 2.0 * MEAS_CODE_TOL_NS * 1.0e-9 * rng_chip_rate,
            $sformatf("%s: %.5f chips counted since the last snapshot, generator %.5f", what,
                      seen, expected));
      meas_check_interval(words[k-1], words[k], carrier_locked(), what);
    end
  end
  u_pps.stop();
endtask
