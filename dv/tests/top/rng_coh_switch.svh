// rng_coh_switch: coherent to non-coherent and back while ranging
// 1.34 M clocks.

// Downlink carrier against the expected phase: M/N times the uplink NCO steps while coherent, the
// register word while non-coherent. The ranging code swings the residual by the index both ways.
bit rng_expect_on = 1'b0;
bit rng_expect_coherent = 1'b1;
real rng_expect_step = 0.0;
real rng_expect_phase = 0.0;
real rng_expect_last_up = 0.0;
stats_t rng_switch_residual;

always @(negedge clk) begin
  if (rng_expect_on) begin
    if (rng_expect_coherent)
      rng_expect_phase += $itor(RNG_M) / $itor(RNG_N) * (nco_unwrapped - rng_expect_last_up);
    else rng_expect_phase += rng_expect_step;
    rng_switch_residual = stats_add(rng_switch_residual, u_dac.phase_cycles - rng_expect_phase);
  end
  rng_expect_last_up = nco_unwrapped;
end

task automatic test_rng_coh_switch();
  longint unsigned lock_clocks;
  real up_hz;
  real nc_hz;
  longint fcw;
  real delay_before;
  real delay_after;
  real delay_back;
  real spread_ns;
  real swing;
  rng_set_code(6, 2, 7, 11, 15, 19, 23, 2);
  rng_rate_settings(2.0e6);
  set_watchdog(
      1_400_000 + rng_code_lock_clocks() + 4 * rng_settle_clocks() +
               3 * longint'(rng_record_clocks()) + 200_000);
  rng_start(60.0e3, 999.0, 1'b1);
  rng_wait_code_lock(rng_code_lock_clocks(), lock_clocks);
  wait_clocks(rng_settle_clocks());
  clear_flags();
  rng_measure_delay(rng_record_clocks(), RNG_SEGMENTS, delay_before, spread_ns);
  $display("coherent: delay %.3f ns", delay_before);

  // non-coherent word 200 Hz off the coherent downlink
  true_frequency(up_hz);
  nc_hz = up_hz * $itor(RNG_M) / $itor(RNG_N) + 200.0;
  fcw = u_ref.hz_to_fcw(nc_hz);
  rng_expect_step = $itor(fcw) / (2.0 ** RBX_NCO_W);
  rng_expect_phase = u_dac.phase_cycles;
  rng_expect_coherent = 1'b1;
  rng_switch_residual = stats_empty();
  rng_expect_on = 1'b1;
  wait_clocks(32_000);

  fork
    begin
      xnco_write(1'b1, 1'b0, RNG_M, RNG_N, nc_hz);
      commit(1 << RBX_GRP_XNCO, 4_000);
    end
    begin
      for (int k = 0; k < 8_000 && u_dut.xnco_exact === 1'b1; k++) @(posedge clk);
      check(u_dut.xnco_exact === 1'b0, "xnco_exact falls at the switch");
      rng_expect_coherent = 1'b0;
    end
  join
  wait_clocks(rng_settle_clocks());
  rng_measure_delay(rng_record_clocks(), RNG_SEGMENTS, delay_after, spread_ns);
  $display("non-coherent: delay %.3f ns", delay_after);
  rng_check_locked("non-coherent");

  // and back
  rng_expect_coherent = 1'b1;
  xnco_write(1'b1, 1'b1, RNG_M, RNG_N, nc_hz);
  commit(1 << RBX_GRP_XNCO, 4_000);
  wait_clocks(rng_settle_clocks());
  rng_measure_delay(rng_record_clocks(), RNG_SEGMENTS, delay_back, spread_ns);
  $display("coherent again: delay %.3f ns", delay_back);
  rng_expect_on = 1'b0;

  swing = 2.0 * RNG_DOWN_INDEX / TWO_PI;
  $display(
      "RNG_RESULT %s delay %.3f / %.3f / %.3f ns, downlink residual %.5f to %.5f cycle (ranging swing %.4f)",
      test_name, delay_before, delay_after, delay_back, rng_switch_residual.low,
      rng_switch_residual.high, swing);
  check(rng_switch_residual.high - rng_switch_residual.low < swing + 0.01,
        "downlink phase continuous across the switches");
  check(
      delay_after - delay_before <= RNG_DELAY_TOL_NS &&
            delay_before - delay_after <= RNG_DELAY_TOL_NS,
      "turnaround delay unchanged in non-coherent mode");
  check(
      delay_back - delay_before <= RNG_DELAY_TOL_NS &&
            delay_before - delay_back <= RNG_DELAY_TOL_NS,
      "turnaround delay unchanged after the return");
  rng_check_locked("after the switches");
endtask
