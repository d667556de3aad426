// transp_sfdr: downlink spectrum with the turnaround carrying a 500 kHz uplink tone. About
// 0.91 M clocks.

localparam real TRANSP_SFDR_TONE_HZ = 500.0e3;
localparam real TRANSP_SFDR_UP_INDEX = 0.3;
localparam int TRANSP_SFDR_GAIN = 2048;
localparam real TRANSP_SFDR_DOPPLER_HZ = 50.0e3;
localparam int TRANSP_SFDR_LINES = 10;

// The carrier and its modulation lines up to the tenth are masked with SFDR_GUARD_BINS either
// side, as in sfdr_tm.
task automatic test_transp_sfdr();
  real expected[$];
  real sfdr;
  real carrier_hz;
  real spur_hz;
  real carrier_expect;
  real doppler_hz;
  doppler_hz = TRANSP_SFDR_DOPPLER_HZ;
  void'($value$plusargs("TRANSP_DOPPLER=%f", doppler_hz));
  set_watchdog(1_400_000 + TRANSP_HANDOVER_CLOCKS + 200_000);
  transp_start(doppler_hz, 1'b0, RNG_DOWN_INDEX);

  // The carrier loop's static phase takes up part of the rng_data range, so we print it, from the
  // downlink mean with a small GAIN against none, together with the loop's own phase detector.
  begin
    real mean_gain;
    real mean_none;
    transp_rgen_write(1'b1, 512);
    commit(1 << RBX_GRP_RGEN, 100);
    wait_clocks(TRANSP_SETTLE_CLOCKS);
    rng_record(32768);
    mean_gain = 0.0;
    foreach (rng_dn[n]) mean_gain += rng_dn[n];
    mean_gain /= rng_dn.size();
    transp_rgen_write(1'b1, 0);
    commit(1 << RBX_GRP_RGEN, 100);
    wait_clocks(TRANSP_SETTLE_CLOCKS);
    rng_record(32768);
    mean_none = 0.0;
    foreach (rng_dn[n]) mean_none += rng_dn[n];
    mean_none /= rng_dn.size();
    $display("static wipe-off phase %.4f rad", (mean_gain - mean_none) * TWO_PI / (
             ($floor(RNG_DOWN_INDEX * 512.0 + 0.5) / 512.0) * 512.0 * 65536.0 / TWO_PI / 16384.0 /
             2047.0));
    for (int k = 0; k < 4; k++) begin
      logic [31:0] word;
      stat_read(RBX_BLK_CPLL, RBX_CPLL_S_PHASE_ERR, word);
      $display("carrier loop PHASE_ERR %.4f rad", $itor($signed(word)) / 65536.0);
      wait_clocks(1000);
    end
  end
  transp_rgen_write(1'b1, TRANSP_SFDR_GAIN);
  commit(1 << RBX_GRP_RGEN, 100);
  u_gen.set_tc(TRANSP_SFDR_UP_INDEX, TRANSP_SFDR_TONE_HZ, 0.0, 2);
  wait_clocks(TRANSP_SETTLE_CLOCKS);

  carrier_expect = FS_HZ / 4.0 + doppler_hz * RNG_M / RNG_N;
  for (int k = 1; k <= TRANSP_SFDR_LINES; k++) begin
    expected.push_back(carrier_expect + k * TRANSP_SFDR_TONE_HZ);
    expected.push_back(carrier_expect - k * TRANSP_SFDR_TONE_HZ);
  end
  for (int run = 0; run < 2; run++) begin
    u_dac.measure_sfdr(SFDR_POINTS, FS_HZ, expected, SFDR_GUARD_BINS, sfdr, carrier_hz, spur_hz);
    $display("SFDR with the transparent ranging tone: %.1f dBc, carrier at %.0f Hz, largest spur at %.0f Hz (%0d points)",
             sfdr, carrier_hz, spur_hz, SFDR_POINTS);
    check(sfdr >= SFDR_MIN_DBC, $sformatf("SFDR %.1f dBc below %.0f", sfdr, SFDR_MIN_DBC));
    check(
        carrier_hz - carrier_expect < 2.0 * FS_HZ / SFDR_POINTS &&
              carrier_expect - carrier_hz < 2.0 * FS_HZ / SFDR_POINTS,
        $sformatf("carrier at %.0f Hz, expected %.0f Hz", carrier_hz, carrier_expect));
  end

  // the ranging really is on: the tone reaches the downlink at the GAIN register's scale
  begin
    real expected_rad;
    real seen_rad;
    transp_up_phase = new[SFDR_POINTS];
    transp_up_fill = 0;
    rng_record(SFDR_POINTS);
    expected_rad = transp_tone_amplitude(transp_up_phase, TRANSP_SFDR_TONE_HZ) *
        TRANSP_SFDR_GAIN * 65536.0 / TWO_PI / 16384.0 *
        ($floor(RNG_DOWN_INDEX * 512.0 + 0.5) / 512.0) / 2047.0 *
        transp_path_gain(TRANSP_SFDR_TONE_HZ);
    seen_rad = transp_tone_amplitude(rng_dn, TRANSP_SFDR_TONE_HZ);
    $display("downlink tone %.5f rad, expected %.5f rad", seen_rad, expected_rad);
    check(seen_rad > expected_rad * 0.9 && seen_rad < expected_rad * 1.1, $sformatf(
          "downlink tone %.5f rad, expected %.5f rad from the uplink tone", seen_rad,
          expected_rad));
  end
  transp_check_running("after the spectrum");
endtask
