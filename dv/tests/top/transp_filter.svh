// transp_filter: response of the turnaround filter to a swept sine tone on the uplink phase,
// through the down-converter, filter, modulator and DAC monitor. About 1.17 M clocks.

localparam real TRANSP_SWEEP_UP_INDEX = 0.1;
localparam real TRANSP_SWEEP_DOWN_INDEX = 0.5;

// GAIN leaves room below the rng_data limit (1.57 rad) for the loop's static phase, which has
// reached 0.7 rad in these runs.
localparam int TRANSP_SWEEP_GAIN = 2048;
localparam int TRANSP_SWEEP_POINTS = 32768;
localparam longint TRANSP_SWEEP_SETTLE = 2048;

// specified response of the filter
localparam real TRANSP_RIPPLE_DB = 0.05;
localparam real TRANSP_STOP_DB = 48.0;
localparam real TRANSP_PASS_HZ = 2.0e6;
localparam real TRANSP_STOP_HZ = 2.75e6;
localparam real TRANSP_DC_GAIN_TOL = 0.01;

// The down-converter adds its CIC droop, which we divide out, and its halfband ripple of
// 0.007 dB, which we allow for twice in the peak-to-peak figure.
localparam real TRANSP_DDC_RIPPLE_DB = 0.014;

// Phase response of the down-converter (5-stage CIC by 2 at 64 MHz) and of the DAC monitor
// (two boxcars of 8 clocks), both for a small phase modulation.
function automatic real transp_path_gain(input real hz);
  real x;
  real boxcar;
  x = PI * hz / FS_HZ;
  boxcar = $sin(8.0 * x) / (8.0 * $sin(x));
  return ($cos(x) ** 5) * boxcar * boxcar;
endfunction

// uplink modulation phase from the generator's baseband with its carrier taken out, recorded
// alongside the downlink
real transp_up_phase[];
int transp_up_fill = 0;

always @(posedge clk) begin
  real phase;
  if (rng_rec_on && transp_up_fill < transp_up_phase.size()) begin
    phase = $atan2(bb_q, bb_i) / TWO_PI - carrier_phase;
    transp_up_phase[transp_up_fill] = phase - $floor(phase + 0.5);
    transp_up_fill++;
  end
end

// Amplitude of a record (in cycles) at one frequency, in rad. A Hann window keeps the carrier
// loop's slow phase wander out of the low tones.
function automatic real transp_tone_amplitude(input real record[], input real hz);
  real sum_i;
  real sum_q;
  real sum_w;
  real w;
  sum_i = 0.0;
  sum_q = 0.0;
  sum_w = 0.0;
  foreach (record[n]) begin
    w = 0.5 - 0.5 * $cos(TWO_PI * n / record.size());
    sum_i += w * record[n] * $cos(TWO_PI * hz * n / FS_HZ);
    sum_q -= w * record[n] * $sin(TWO_PI * hz * n / FS_HZ);
    sum_w += w;
  end
  return 2.0 * $sqrt(sum_i * sum_i + sum_q * sum_q) / sum_w * TWO_PI;
endfunction

task automatic test_transp_filter();
  real tones_hz[$];
  real response_db[$];
  real down_rad;
  real nominal;
  real pass_low;
  real pass_high;
  int down_word;
  tones_hz = '{
      62.5e3,
      250.0e3,
      500.0e3,
      750.0e3,
      1.0e6,
      1.25e6,
      1.5e6,
      1.75e6,
      2.0e6,
      2.75e6,
      3.0e6
  };
  set_watchdog(
      1_400_000 + TRANSP_HANDOVER_CLOCKS + tones_hz.size() * (TRANSP_SWEEP_SETTLE + TRANSP_SWEEP_POINTS + 100));
  transp_start(0.0, 1'b0, TRANSP_SWEEP_DOWN_INDEX);

  // EN cleared and set again, so that SAT counts from the sweep's own GAIN
  transp_rgen_write(1'b0, TRANSP_SWEEP_GAIN);
  commit(1 << RBX_GRP_RGEN, 100);
  transp_rgen_write(1'b1, TRANSP_SWEEP_GAIN);
  commit(1 << RBX_GRP_RGEN, 100);
  wait_clocks(TRANSP_SETTLE_CLOCKS);
  transp_check_running("before the sweep");

  // rng_data per rad of uplink phase, as the GAIN register states it, and the index as written
  down_word = $rtoi($floor(TRANSP_SWEEP_DOWN_INDEX * 512.0 + 0.5));
  down_rad  = $itor(down_word) / 512.0;
  nominal   = TRANSP_SWEEP_GAIN * 65536.0 / TWO_PI / 16384.0 * down_rad / 2047.0;

  pass_low  = 1.0e30;
  pass_high = -1.0e30;
  foreach (tones_hz[k]) begin
    real amplitude;
    real uplink;
    real db;
    u_gen.set_tc(TRANSP_SWEEP_UP_INDEX, tones_hz[k], 0.0, 2);
    wait_clocks(TRANSP_SWEEP_SETTLE);
    transp_up_phase = new[TRANSP_SWEEP_POINTS];
    transp_up_fill  = 0;
    rng_record(TRANSP_SWEEP_POINTS);
    uplink = transp_tone_amplitude(transp_up_phase, tones_hz[k]);
    amplitude = transp_tone_amplitude(rng_dn, tones_hz[k]);
    db = 20.0 * $log10(amplitude / (uplink * nominal * transp_path_gain(tones_hz[k])));
    response_db.push_back(db);
    begin
      $display("RNG_RESULT %s tone %.0f Hz: uplink %.6f rad, downlink %.6f rad, filter %.4f dB",
               test_name, tones_hz[k], uplink, amplitude, db);
    end
    if (tones_hz[k] <= TRANSP_PASS_HZ) begin
      if (db < pass_low) pass_low = db;
      if (db > pass_high) pass_high = db;
    end
  end

  $display("RNG_RESULT %s passband %.4f to %.4f dB (%.4f dB peak to peak)", test_name, pass_low,
           pass_high, pass_high - pass_low);
  check(pass_high - pass_low <= TRANSP_RIPPLE_DB + TRANSP_DDC_RIPPLE_DB, $sformatf(
        "passband ripple %.4f dB peak to peak", pass_high - pass_low));
  check(response_db[0] <= 20.0 * $log10(1.0 + TRANSP_DC_GAIN_TOL
        ) + TRANSP_RIPPLE_DB && response_db[0] >= 20.0 * $log10(1.0 - TRANSP_DC_GAIN_TOL
        ) - TRANSP_RIPPLE_DB, $sformatf(
        "gain at %.0f Hz %.4f dB from the GAIN register's scale", tones_hz[0], response_db[0]));
  foreach (tones_hz[k]) begin
    if (tones_hz[k] >= TRANSP_STOP_HZ)
      check(response_db[k] <= pass_high - TRANSP_STOP_DB, $sformatf(
            "stopband tone %.0f Hz at %.2f dB, passband top %.2f dB",
            tones_hz[k],
            response_db[k],
            pass_high
            ));
  end
  transp_check_running("after the sweep");
endtask
