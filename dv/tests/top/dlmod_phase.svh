// dlmod_phase: downlink carrier phase against the clock count from the end of the core reset
// 900 clocks.

// clock count of the reload clock after the last core reset
longint unsigned core_reload_cycle = 0;
int rst_high_edges = 0;

always @(posedge clk) begin
  if (rst_n !== 1'b1) begin
    rst_high_edges = 0;
  end else begin
    rst_high_edges++;
    if (rst_high_edges == 2) core_reload_cycle = cycle + 1;
  end
end

// With the turnaround NCO disabled (phase zero) and no modulation, the DAC word of clock n is
// A cos(pi (n - 10) / 2), n = 0 in the reload clock. The pipeline holds reset values up to n = 12.
task automatic dlmod_phase_check(input int amplitude, input int clocks, input string when);
  real expected;
  real error;
  real worst;
  longint n;
  longint first;
  worst = 0.0;
  wait (rst_high_edges >= 2);
  wait (cycle >= core_reload_cycle + RBX_DLMOD_LAT);
  for (int k = 0; k < clocks; k++) begin
    @(negedge clk);
    n = longint'(cycle - core_reload_cycle);
    if (k == 0) first = n;
    expected = amplitude * (32767.0 / 32768.0) * $cos(PI * (n - 10) / 2.0);
    error = $itor(dac_data) - expected;
    if (error < 0.0) error = -error;
    if (error > worst) worst = error;
    if (error > 0.7)
      fail($sformatf("%s: DAC word %0d in clock %0d after the reload, expected %.2f", when,
                     dac_data, n, expected));
  end
  $display("%s: %0d DAC words from clock %0d after the reload, largest error %.3f LSB", when,
           clocks, first, worst);
endtask

task automatic test_dlmod_phase();
  int amplitude;
  set_watchdog(20_000);
  start_up();
  u_gen.set_enable(1'b0);
  amplitude = $rtoi($floor(0.9 * 8191.0 + 0.5));

  // enabled long after the reset: the ramp has run on
  dlmod_write(1'b1, 0.9, 0.0, 1'b0, 0.0, 0.0, 0.0);
  commit(1 << RBX_GRP_DLMOD, 2000);
  wait_clocks(4);
  dlmod_phase_check(amplitude, 400, "after the commit");

  // core reset alone: the modulator reloads EN and the ramp starts again
  pulse_rst_n(5 + $urandom_range(0, 3));
  dlmod_phase_check(amplitude, 400, "after a core reset");
endtask
