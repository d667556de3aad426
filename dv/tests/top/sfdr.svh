// sfdr_carrier and sfdr_tm: downlink spectrum at the DAC
// 5.3e4 clocks each (two 16384-point captures).

localparam real SFDR_MIN_DBC = 75.0;
localparam int SFDR_POINTS = 16384;
localparam int SFDR_GUARD_BINS = 6;
localparam real SFDR_OFFSET_HZ = 1_234_567.0;
localparam real SFDR_SC_HZ = 64.0e3;
localparam real SFDR_TM_INDEX = 0.5;
localparam int SFDR_SC_LINES = 10;

// The carrier and, with telemetry, its subcarrier lines up to the tenth
// are masked with SFDR_GUARD_BINS either side. Every other bin from DC to
// fs/2 counts, DC and the first bins above it excepted.
task automatic test_sfdr(input bit telemetry);
  real expected[$];
  real sfdr;
  real carrier_hz;
  real spur_hz;
  real carrier_expect;
  set_watchdog(400_000);
  start_up();
  u_gen.set_enable(1'b0);
  u_tm.set_pattern(2);

  xnco_write(1'b1, 1'b0, 240, 221, SFDR_OFFSET_HZ);
  if (telemetry) dlmod_write(1'b1, 0.9, SFDR_TM_INDEX, 1'b1, 1000.0, SFDR_SC_HZ, 0.0);
  else dlmod_write(1'b1, 0.9, 0.0, 1'b0, 0.0, 0.0, 0.0);
  commit((1 << RBX_GRP_XNCO) | (1 << RBX_GRP_DLMOD), 2000);
  wait_clocks(20_000);

  carrier_expect = FS_HZ / 4.0 + u_ref.fcw_to_hz(u_ref.hz_to_fcw(SFDR_OFFSET_HZ));
  if (telemetry) begin
    for (int k = 1; k <= SFDR_SC_LINES; k++) begin
      expected.push_back(carrier_expect + k * SFDR_SC_HZ);
      expected.push_back(carrier_expect - k * SFDR_SC_HZ);
    end
  end

  for (int run = 0; run < 2; run++) begin
    u_dac.measure_sfdr(SFDR_POINTS, FS_HZ, expected, SFDR_GUARD_BINS, sfdr, carrier_hz, spur_hz);
    $display("SFDR %s: %.1f dBc, carrier at %.0f Hz, largest spur at %.0f Hz (%0d points)",
             telemetry ? "with telemetry" : "carrier only", sfdr, carrier_hz, spur_hz, SFDR_POINTS);
    check(sfdr >= SFDR_MIN_DBC, $sformatf("SFDR %.1f dBc below %.0f", sfdr, SFDR_MIN_DBC));
    check(
        carrier_hz - carrier_expect < 2.0 * FS_HZ / SFDR_POINTS &&
              carrier_expect - carrier_hz < 2.0 * FS_HZ / SFDR_POINTS,
        $sformatf("carrier at %.0f Hz, expected %.0f Hz", carrier_hz, carrier_expect));
  end
  check(u_dac.amplitude > 0.8 * 8191.0 * 0.9 || telemetry, $sformatf(
        "carrier amplitude %.0f LSB", u_dac.amplitude));
endtask
