// rng_status_freq: DLL code frequency and integrator words against the uplink code rate, aid off
// 0.65 M clocks.

// Status offsets of block 8 as the register page numbers them. The include's constants would
// move together with the RTL's.
localparam int RNG_STAT_FREQ_LO = 1;
localparam int RNG_STAT_FREQ_HI = 2;
localparam int RNG_STAT_INT_LO = 3;
localparam int RNG_STAT_INT_HI = 4;
localparam int RNG_STAT_ERROR = 6;

localparam real RNG_STATUS_DOPPLER_HZ = -80.0e3;
localparam int RNG_STATUS_SAMPLES = 64;
localparam int RNG_STATUS_ATTEMPTS = 64;

// one coherent sample of the loop words
typedef struct {
  logic [31:0] error;
  logic [31:0] int_lo;
  logic [31:0] int_hi;
  logic [31:0] freq_lo;
  logic [31:0] freq_hi;
  int attempts;
} rng_status_t;

// The words are live and an update writes e, then I, then F over 10 clocks. We read them in that
// order twice and keep a set whose two passes agree, which then belongs to a single update.
task automatic rng_status_read(output rng_status_t sample);
  logic [31:0] first[5];
  logic [31:0] second[5];
  int offsets[5];
  bit same;
  offsets = '{RNG_STAT_ERROR, RNG_STAT_INT_LO, RNG_STAT_INT_HI, RNG_STAT_FREQ_LO,
              RNG_STAT_FREQ_HI};
  for (int attempt = 1; attempt <= RNG_STATUS_ATTEMPTS; attempt++) begin
    foreach (offsets[k]) stat_read(RBX_BLK_RDLL, offsets[k], first[k]);
    foreach (offsets[k]) stat_read(RBX_BLK_RDLL, offsets[k], second[k]);
    same = 1'b1;
    foreach (offsets[k]) if (first[k] !== second[k]) same = 1'b0;
    if (same) begin
      sample.error = first[0];
      sample.int_lo = first[1];
      sample.int_hi = first[2];
      sample.freq_lo = first[3];
      sample.freq_hi = first[4];
      sample.attempts = attempt;
      return;
    end
  end
  fail($sformatf("DLL loop words not stable over two passes in %0d attempts",
                 RNG_STATUS_ATTEMPTS));
endtask

// x 2^-24, rounded half to even
function automatic longint rng_round_24(input longint x);
  longint whole;
  longint fraction;
  whole = x >>> 24;
  fraction = x & 64'shFF_FFFF;
  if (fraction > 64'sh80_0000 || (fraction == 64'sh80_0000 && whole[0])) whole++;
  return whole;
endfunction

task automatic test_rng_status_freq();
  longint unsigned lock_clocks;
  rng_status_t sample;
  logic [31:0] k1;
  logic [31:0] k2;
  real word_per_chip;
  real k1_words;
  real k2_words;
  real uplink_word;
  real doppler_word;
  real error_limit;
  real sweep_clocks;
  real slow_words;
  real freq_tol;
  real int_tol;
  real mean_tol;
  real freq_worst;
  real int_worst;
  real loop_sum;
  real loop_sum_sq;
  real loop_mean;
  real loop_stderr;
  real freq_sum;
  longint nominal;
  longint freq;
  longint integ;
  longint expected;
  longint sum_worst;
  int error;
  int retries;
  int spacing;

  rng_set_code(6, 2, 7, 11, 15, 19, 23, 2);
  rng_rate_settings(2.0e6);
  rng_aid = 1'b0;
  set_watchdog(1_400_000 + rng_code_lock_clocks() + rng_settle_clocks() + 600_000);
  rng_start(RNG_STATUS_DOPPLER_HZ, 999.0, 1'b1);
  rng_wait_code_lock(rng_code_lock_clocks(), lock_clocks);
  $display("code lock %0d clocks after carrier lock", lock_clocks);
  wait_clocks(rng_settle_clocks());
  clear_flags();

  // expected words
  word_per_chip = (2.0 ** RBX_NCO_W) / FS_HZ;
  nominal = longint'(rng_chip_rate * word_per_chip);
  uplink_word = rng_chip_rate * (1.0 + RNG_STATUS_DOPPLER_HZ / RNG_RF_HZ) * word_per_chip;
  doppler_word = uplink_word - $itor(nominal);

  // The code Doppler slides the code across one 8 Msps sample in sweep_clocks. The samples are
  // spread evenly over one such sweep, so that every arrival phase is taken once.
  sweep_clocks = FS_HZ / (8.0e6 / rng_chip_rate) /
      (((doppler_word < 0.0) ? -doppler_word : doppler_word) / word_per_chip);
  spacing = $rtoi(sweep_clocks / RNG_STATUS_SAMPLES + 0.5);

  k1 = rng_k1_word();
  k2 = rng_k2_word();
  if (k1[21:16] > 24) fail("K1 shift above 24, whose rounding the sum below leaves out");
  k1_words = $itor(k1[15:0]) / (2.0 ** k1[21:16]);
  k2_words = $itor(k2[15:0]) / (2.0 ** k2[21:16]);

  // Tolerances. Without noise, e in lock comes only from chip edges that a dump boundary cuts,
  // because the early-minus-late of an edge wholly inside one dump cancels at the tracking point.
  // At 1/4-chip spacing and 4 samples a chip an edge reaches the taps from at most three samples
  // on either side, each worth at most q (S(1/8) - S(-1/8)) / 2 = 0.475 q dump LSB, with q the
  // ranging amplitude on Q. With a cut edge at both ends of a dump and a prompt of no less than
  // the 2.4 q the DLL thresholds assume, abs(e) stays below 6 x 0.475 / 2.4 = 1.19. F then lies
  // within K1 times that of the loop frequency FREQ + I 2^-24, which sits off the uplink word by
  // K2 times the part of the last cut edge still to come (at most half the limit). The loop
  // frequency also follows the tracking point as it moves with the arrival phase. The turnaround
  // delay holds within 2 ns, and taking that as one sinusoidal cycle per sweep bounds the rate.
  error_limit = 6.0 * 0.475 / 2.4 * 65536.0;
  slow_words = TWO_PI * RNG_DELAY_TOL_NS * 1.0e-9 * FS_HZ / sweep_clocks * rng_chip_rate *
      word_per_chip;
  int_tol = k2_words * error_limit / 2.0 + slow_words;
  freq_tol = k1_words * error_limit + int_tol + 1.0;
  $display(
      "nominal FREQ %0d, uplink code word %.1f (Doppler %.1f words), K1 %.3f K2 %.4f words per error LSB",
      nominal, uplink_word, doppler_word, k1_words, k2_words);
  $display(
      "limits: e %.0f LSB, FREQ %.0f words, integrator %.0f words, bias drift %.0f words; %0d samples %0d clocks apart over a sweep of %.0f clocks",
      error_limit, freq_tol, int_tol, slow_words, RNG_STATUS_SAMPLES, spacing, sweep_clocks);

  freq_worst = 0.0;
  int_worst = 0.0;
  sum_worst = 0;
  loop_sum = 0.0;
  loop_sum_sq = 0.0;
  freq_sum = 0.0;
  retries = 0;
  for (int n = 0; n < RNG_STATUS_SAMPLES; n++) begin
    real freq_off;
    real int_off;
    longint sum_off;
    rng_status_read(sample);
    retries += sample.attempts - 1;
    freq = longint'({sample.freq_hi[7:0], sample.freq_lo});
    integ = longint'({sample.int_hi, sample.int_lo});
    error = int'($signed(sample.error));

    // With the aid off F = FREQ + (I + K1 e) 2^-24, rounded half to even as one wide sum, so it
    // must hold exactly. A limit from the proportional term would be millions of words, while a
    // wrong INT_LO moves I 2^-24 by less than 256.
    expected = nominal + rng_round_24(integ + longint'(k1[15:0]) * longint'(error) *
                                      (64'sd1 << (24 - k1[21:16])));
    freq_off = $itor(freq) - uplink_word;
    int_off = $itor(integ) / (2.0 ** 24) - doppler_word;
    sum_off = freq - expected;
    $display(
        "sample %0d: FREQ_HI 0x%08h FREQ_LO 0x%08h INT_HI 0x%08h INT_LO 0x%08h ERROR %0d, F %0d (%.1f off the uplink), I %.3f (%.1f off the Doppler), sum %0d (%0d off)",
        n, sample.freq_hi, sample.freq_lo, sample.int_hi, sample.int_lo, error, freq, freq_off,
        $itor(integ) / (2.0 ** 24), int_off, expected, sum_off);
    check(sample.freq_hi[31:8] == 24'd0, $sformatf(
          "sample %0d: FREQ_HI bits 31:8 read 0x%06h", n, sample.freq_hi[31:8]));
    check(freq_off <= freq_tol && -freq_off <= freq_tol, $sformatf(
          "sample %0d: FREQ %0d is %.0f words off the uplink code word (limit %.0f)", n, freq,
          freq_off, freq_tol));
    check(int_off <= int_tol && -int_off <= int_tol, $sformatf(
          "sample %0d: integrator %.1f words is %.0f off the code Doppler (limit %.0f)", n,
          $itor(integ) / (2.0 ** 24), int_off, int_tol));
    check(sum_off == 0, $sformatf(
          "sample %0d: FREQ %0d, but FREQ word + (I + K1 e) 2^-24 gives %0d", n, freq, expected));
    if (freq_off > freq_worst) freq_worst = freq_off;
    if (-freq_off > freq_worst) freq_worst = -freq_off;
    if (int_off > int_worst) int_worst = int_off;
    if (-int_off > int_worst) int_worst = -int_off;
    if (sum_off > sum_worst) sum_worst = sum_off;
    if (-sum_off > sum_worst) sum_worst = -sum_off;
    loop_sum += int_off;
    loop_sum_sq += int_off * int_off;
    freq_sum += freq_off;
    wait_clocks(spacing);
  end

  // The cut-edge part of the integrator takes the sign of its edge, so it averages like
  // independent noise, and the bias drift has no mean over a whole sweep. We allow four standard
  // errors of the mean.
  loop_mean = loop_sum / RNG_STATUS_SAMPLES;
  loop_stderr = $sqrt((loop_sum_sq - RNG_STATUS_SAMPLES * loop_mean * loop_mean) /
                      (RNG_STATUS_SAMPLES - 1) / RNG_STATUS_SAMPLES);
  mean_tol = 4.0 * loop_stderr;
  $display("RNG_RESULT %s: %0d samples (%0d retries), FREQ within %.0f words of %.1f (limit %.0f, %.1f times that; 2^32 is %.0f times the limit)",
           test_name, RNG_STATUS_SAMPLES, retries, freq_worst, uplink_word, freq_tol,
           freq_tol / freq_worst, (2.0 ** 32) / freq_tol);
  $display("RNG_RESULT %s: integrator within %.0f words of %.1f (limit %.0f, %.1f times that; one INT_HI LSB is 256 words)",
           test_name, int_worst, doppler_word, int_tol, int_tol / int_worst);
  $display("RNG_RESULT %s: FREQ against FREQ word + (I + K1 e) 2^-24: worst %0d words, exact required",
           test_name, sum_worst);
  $display("RNG_RESULT %s: mean of FREQ word + I 2^-24 %.1f words off %.1f, standard error %.1f, limit %.1f (%.1f times that); mean of F %.1f off",
           test_name, loop_mean, uplink_word, loop_stderr, mean_tol,
           mean_tol / ((loop_mean < 0.0) ? -loop_mean : loop_mean), freq_sum / RNG_STATUS_SAMPLES);
  check(loop_mean <= mean_tol && -loop_mean <= mean_tol, $sformatf(
        "mean loop frequency %.1f words off the uplink code word (limit %.1f)", loop_mean,
        mean_tol));
  rng_check_locked("after the samples");
endtask
