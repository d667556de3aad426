// phase_err_top, phase_err_top_ch1: carrier phase-error RMS against linear PLL theory at full
// length on channel 0 or 1, through the ADC, the DDC and the AGC. 3 kHz at d = 3, loop SNR 20 dB,
// 10 kHz/s ramp. About 3.0e6 clocks to lock and settle, then PHASE_TOP_CLOCKS measured (default
// 2.56e8, 4 s).

localparam real PHASE_TOP_BL_HZ = 3000.0;
localparam real PHASE_TOP_LOOP_SNR_DB = 20.0;
localparam real PHASE_TOP_OFFSET_HZ = 90.0e3;
localparam real PHASE_TOP_RATE_HZ_S = 10.0e3;
localparam longint unsigned PHASE_TOP_CLOCKS = 256_000_000;
localparam longint unsigned PHASE_TOP_SETTLE_CLOCKS = 2_048_000;  // 32 ms, 8 amplitude time constants
localparam int PHASE_TOP_AMP_SHIFT = 12;
localparam int PHASE_TOP_STRIDE = 8;
localparam real PHASE_TOP_TARGET = 0.10;

task automatic test_phase_err_top(input int channel);
  cpll_setup_t setup;
  longint unsigned lock_clocks;
  longint unsigned clocks;
  longint unsigned start;
  logic [31:0] k1, k2, k3;
  logic [31:0] flags;
  trend_t err;
  real bl;
  real cn0;
  real amp;
  real gain;
  real gain_end;
  real theory;
  real measured;
  real about_mean;
  real spread;
  real ratio;
  real offset_now;
  int unsigned clips;
  clocks = PHASE_TOP_CLOCKS;
  void'($value$plusargs("PHASE_TOP_CLOCKS=%d", clocks));
  set_watchdog(4_000_000 + clocks + clocks / 8);
  start_up();
  fig_select(channel);

  // noise for the stated loop SNR at the programmed loop's noise bandwidth
  cpll_gains(PHASE_TOP_BL_HZ, 3, k1, k2, k3);
  bl = u_ref.cpll_noise_bw_hz(k1, k2, k3, 3);
  cn0 = u_ref.cn0_for_loop_snr(PHASE_TOP_LOOP_SNR_DB, PHASE_TOP_BL_HZ);
  theory = u_ref.thermal_jitter_rad(cn0, bl);
  $display("loop noise bandwidth %.1f Hz (design %.0f Hz), C/N0 %.2f dBHz, theory %.4f rad", bl,
           PHASE_TOP_BL_HZ, cn0, theory);
  amp = uplink_amp_for_cn0(cn0, 0.2);
  uplink_carrier(amp, PHASE_TOP_OFFSET_HZ, PHASE_TOP_RATE_HZ_S, cn0);
  start = cycle;
  fig_agc_up(gain);

  // The carrier has moved on the ramp while the AGC settled. The amplitude filter and the floor
  // are those of the carrier bench, a time constant near 4 ms and half the carrier amplitude after
  // the AGC gain. The 16-dump filter of the other top-level tests puts its own noise on the
  // detector gain, which linear theory leaves out.
  offset_now = PHASE_TOP_OFFSET_HZ + PHASE_TOP_RATE_HZ_S * $itor(cycle - start) / FS_HZ;
  setup = cpll_default(offset_now + 100.0);
  setup.wide_bl_hz = PHASE_TOP_BL_HZ;
  setup.wide_d = 3;
  setup.track_bl_hz = PHASE_TOP_BL_HZ;
  setup.track_d = 3;
  setup.amp_shift = PHASE_TOP_AMP_SHIFT;
  setup.amp_floor = 2 * amp_floor_for(amp * gain);
  void'($value$plusargs("AMP_SHIFT=%d", setup.amp_shift));
  cpll_write(setup);
  commit(1 << RBX_GRP_CPLL, 2000);
  fig_wait_lock(600_000, lock_clocks);
  $display("carrier lock after %0d clocks", lock_clocks);
  wait_clocks(PHASE_TOP_SETTLE_CLOCKS);
  clear_flags();
  fig_clear_clips();

  // The pipeline delay of the DDC and the loop times the ramp gives an offset that grows with
  // the Doppler, so the residual is taken about its least-squares line.
  err = trend_empty($itor(cycle) / FS_HZ);
  for (longint unsigned k = 0; k < clocks; k += PHASE_TOP_STRIDE) begin
    repeat (PHASE_TOP_STRIDE) @(negedge clk);
    err = trend_add(err, $itor(cycle) / FS_HZ, TWO_PI * phase_error_cycles);
    if (!fig_locked()) fail($sformatf("carrier lock lost at clock %0d", cycle));
  end
  clips = fig_clips();
  fig_agc_gain(gain_end);
  read_flags(flags);

  measured = trend_rms_line(err);
  about_mean = trend_rms_mean(err);
  ratio = measured / theory;

  // The RMS over T seconds of a loop of noise bandwidth B_L scatters by 1 / sqrt(4 B_L T).
  spread = 1.0 / $sqrt(4.0 * bl * $itor(clocks) / FS_HZ);
  $display("error about its line %.4f rad, about its mean %.4f rad, trend %.4f rad/s", measured,
           about_mean, trend_slope(err));
  $display("span %.4f rad, %0d ADC clips in %0d clocks, AGC gain %.3f dB at the end",
           err.high - err.low, clips, clocks, 20.0 * $log10(gain_end));
  $display(
      "PHASE_TOP_RESULT channel=%0d bl_hz=%.0f loop_snr_db=%.1f amp_shift=%0d seconds=%.3f clocks=%0d theory_rad=%.4f rms_rad=%.4f ratio=%.4f spread=%.4f limit=%.4f",
      channel, PHASE_TOP_BL_HZ, PHASE_TOP_LOOP_SNR_DB, setup.amp_shift, $itor(clocks) / FS_HZ, clocks,
      theory, measured, ratio, spread, PHASE_TOP_TARGET + 3.0 * spread);
  check(
      ratio - 1.0 < PHASE_TOP_TARGET + 3.0 * spread &&
            1.0 - ratio < PHASE_TOP_TARGET + 3.0 * spread,
      $sformatf("phase error RMS %.4f rad against theory %.4f rad", measured, theory));
  check(err.high - err.low < TWO_PI, "no cycle slip");
  check(!flags[RBX_FLAG_CPLL_LOSS], "no loss of carrier lock flagged");
  check(clips < clocks / 10000, $sformatf("%0d ADC clips", clips));
endtask
