// phase_err_short: carrier phase-error RMS against linear PLL theory
// 3 kHz, d = 3, loop SNR 20 dB, 10 kHz/s ramp. 2.1e6 clocks, of
// which PHASE_ERR_CLOCKS are measured.

localparam real PHASE_ERR_BL_HZ = 3000.0;
localparam real PHASE_ERR_LOOP_SNR_DB = 20.0;
localparam longint unsigned PHASE_ERR_CLOCKS = 1_280_000;  // 20 ms
localparam real PHASE_ERR_TARGET = 0.10;
localparam longint unsigned PHASE_ERR_SETTLE_CLOCKS = 512_000;  // 8 ms

task automatic test_phase_err_short();
  cpll_setup_t setup;
  longint unsigned lock_clocks;
  logic [31:0] k1, k2, k3;
  stats_t err;
  real bl;
  real cn0;
  real theory;
  real measured;
  real independent;
  real margin;
  real amp;
  longint unsigned clocks;
  clocks = PHASE_ERR_CLOCKS;
  void'($value$plusargs("PHASE_ERR_CLOCKS=%d", clocks));
  set_watchdog(1_400_000 + clocks);
  start_up();

  // noise for the stated loop SNR at the programmed loop's noise bandwidth
  cpll_gains(PHASE_ERR_BL_HZ, 3, k1, k2, k3);
  bl = u_ref.cpll_noise_bw_hz(k1, k2, k3, 3);
  cn0 = u_ref.cn0_for_loop_snr(PHASE_ERR_LOOP_SNR_DB, PHASE_ERR_BL_HZ);
  theory = u_ref.thermal_jitter_rad(cn0, bl);
  $display("loop noise bandwidth %.1f Hz (design %.0f Hz), C/N0 %.2f dBHz, theory %.4f rad", bl,
           PHASE_ERR_BL_HZ, cn0, theory);
  amp = uplink_amp_for_cn0(cn0, 0.2);
  uplink_carrier(amp, 90.0e3, 10.0e3, cn0);

  ddc_enable();
  setup = cpll_default(90.0e3 + 100.0);
  setup.wide_bl_hz = PHASE_ERR_BL_HZ;
  setup.wide_d = 3;
  setup.track_bl_hz = PHASE_ERR_BL_HZ;
  setup.track_d = 3;
  setup.amp_floor = amp_floor_for(amp);
  cpll_write(setup);
  commit((1 << RBX_GRP_DDC) | (1 << RBX_GRP_CPLL), 2000);
  wait_lock(600_000, lock_clocks);
  wait_clocks(PHASE_ERR_SETTLE_CLOCKS);

  err = stats_empty();
  for (longint unsigned k = 0; k < clocks; k++) begin
    @(negedge clk);
    err = stats_add(err, phase_error_cycles);
  end
  measured = TWO_PI * stats_rms_about_mean(err);

  // about 2 B_L independent samples a second; two standard deviations of
  // the RMS estimate go on top of the target
  independent = 2.0 * bl * $itor(clocks) / FS_HZ;
  margin = 2.0 / $sqrt(2.0 * independent);
  $display("phase error RMS %.4f rad, theory %.4f rad, ratio %.3f, limit +-%.3f (%0d clocks)",
           measured, theory, measured / theory, PHASE_ERR_TARGET + margin, clocks);
  check(
      measured / theory - 1.0 < PHASE_ERR_TARGET + margin &&
            1.0 - measured / theory < PHASE_ERR_TARGET + margin,
      $sformatf("phase error RMS %.4f rad against theory %.4f rad", measured, theory));
  check(carrier_locked(), "lock held");
endtask
