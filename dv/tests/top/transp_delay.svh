// transp_delay_*: mean turnaround delay of the transparent build by correlating the downlink
// against the uplink code, for a PN code at 2 Mchip/s and 100 kchip/s and a 500 kHz range-clock
// tone. About 0.92 M clocks, 0.95 M at 100 kchip/s. At 100 kchip/s the carrier loop's phase
// wander, which this build turns around with the code, leaves the 256-chip mean uncertain by about
// 15 ns (eight segments spread over 30 to 80 ns), so those points cannot resolve the 2 ns target.

localparam real TRANSP_TONE_CHIP_RATE = 1.0e6;

// code: 0 for the PN code (majority of five components, 504735 chips), 1 for the range clock
task automatic test_transp_delay(input real doppler_hz, input real chip_rate, input int code);
  real delay_ns;
  real period_clocks;
  if (code == 0) rng_set_code(5, 7, 11, 15, 19, 23, 0, 1);
  else rng_set_code(1, 2, 0, 0, 0, 0, 0, 1);
  rng_rate_settings(chip_rate);
  transp_loop_settings(chip_rate);
  set_watchdog(
      1_400_000 + transp_handover_clocks + transp_track_settle + TRANSP_SETTLE_CLOCKS + longint'(transp_record_clocks()) + 100_000);
  transp_start(doppler_hz, 1'b1, RNG_DOWN_INDEX);
  transp_check_running("before the measurement");
  period_clocks = (code == 0) ? 0.0 : 2.0 * FS_HZ / (chip_rate * (1.0 + doppler_hz / RNG_RF_HZ));
  transp_measure_delay(
      period_clocks, $sformatf(
      "doppler %.0f Hz, %.0f chip/s, %s", doppler_hz, chip_rate, (code == 0) ? "PN code" : "tone"),
      delay_ns);
  transp_check_running("after the measurement");
endtask

// transp_delay_<doppler>_<rate>: doppler m200k, m100k, 0, p100k or p200k, rate 2m, 1m, 500k,
// 100k or tone
real transp_point_doppler_hz;
real transp_point_rate;
int transp_point_code;

function automatic bit transp_delay_point(input string name);
  string rest;
  int split;
  if (name.len() < 14 || name.substr(0, 12) != "transp_delay_") return 1'b0;
  rest  = name.substr(13, name.len() - 1);
  split = -1;
  for (int k = 0; k < rest.len(); k++) if (rest[k] == "_") split = k;
  if (split < 1) return 1'b0;
  case (rest.substr(
      0, split - 1
  ))
    "m200k": transp_point_doppler_hz = -200.0e3;
    "m100k": transp_point_doppler_hz = -100.0e3;
    "0": transp_point_doppler_hz = 0.0;
    "p100k": transp_point_doppler_hz = 100.0e3;
    "p200k": transp_point_doppler_hz = 200.0e3;
    default: return 1'b0;
  endcase
  transp_point_code = 0;
  case (rest.substr(
      split + 1, rest.len() - 1
  ))
    "2m": transp_point_rate = 2.0e6;
    "1m": transp_point_rate = 1.0e6;
    "500k": transp_point_rate = 500.0e3;
    "100k": transp_point_rate = 100.0e3;
    "tone": begin
      transp_point_rate = TRANSP_TONE_CHIP_RATE;
      transp_point_code = 1;
    end
    default: return 1'b0;
  endcase
  return 1'b1;
endfunction
