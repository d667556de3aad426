// coh_switch: coherent -> non-coherent -> coherent with telemetry on
// 6.5e5 clocks.

localparam real COH_SWITCH_TM_INDEX = 0.3;
localparam real COH_SWITCH_TOL_CYCLES = 0.01;

// Expected downlink phase: M/N x the uplink NCO steps in coherent mode, the
// register word in non-coherent mode, continuous across switches. Taking
// the uplink NCO rather than the true carrier keeps the loop's own
// tracking error out of the residual.
bit expect_on = 1'b0;
bit expect_coherent = 1'b1;
real expect_ratio = 1.0;
real expect_step = 0.0;
real expect_phase = 0.0;
real expect_last_up = 0.0;
stats_t switch_residual;

always @(negedge clk) begin
  if (expect_on) begin
    if (expect_coherent) expect_phase += expect_ratio * (nco_unwrapped - expect_last_up);
    else expect_phase += expect_step;
    switch_residual = stats_add(switch_residual, u_dac.phase_cycles - expect_phase);
    if (verbose && cycle % 4096 == 0)
      $display(
          "  %0d: residual %.5f coherent %0b exact %0b",
          cycle,
          u_dac.phase_cycles - expect_phase,
          expect_coherent,
          u_dut.xnco_exact
      );
  end
  expect_last_up = nco_unwrapped;
end

task automatic xnco_mode_commit(input bit coherent, input int m, input int n, input real hz);
  xnco_write(1'b1, coherent, m, n, hz);
  commit(1 << RBX_GRP_XNCO, 4_000);
endtask

task automatic test_coh_switch();
  longint unsigned apply_wait;
  real up_hz;
  real nc_hz;
  longint fcw;
  set_watchdog(1_800_000);
  start_up();
  u_tm.set_pattern(0);
  uplink_carrier(0.5, 60.0e3, 0.0, 999.0);
  begin
    cpll_setup_t setup;
    longint unsigned lock_clocks;
    ddc_enable();
    setup = cpll_default(60.0e3 + 100.0);
    setup.track_bl_hz = 1000.0;
    setup.track_d = 3;
    cpll_write(setup);
    xnco_write(1'b1, 1'b1, 240, 221, 0.0);
    dlmod_write(1'b1, 0.9, COH_SWITCH_TM_INDEX, 1'b0, 2000.0, 0.0, 0.0);
    commit((1 << RBX_GRP_DDC) | (1 << RBX_GRP_CPLL) | (1 << RBX_GRP_XNCO) | (1 << RBX_GRP_DLMOD),
           2000);
    wait_lock(900_000, lock_clocks);
  end
  wait_clocks(64_000);

  // non-coherent word 200 Hz off the coherent downlink
  true_frequency(up_hz);
  nc_hz = up_hz * 240.0 / 221.0 + 200.0;
  fcw = u_ref.hz_to_fcw(nc_hz);
  expect_ratio = 240.0 / 221.0;
  expect_step = $itor(fcw) / (2.0 ** RBX_NCO_W);
  expect_phase = u_dac.phase_cycles;
  expect_coherent = 1'b1;
  switch_residual = stats_empty();
  expect_on = 1'b1;
  wait_clocks(64_000);

  // to non-coherent: xnco_exact falls at the switch
  fork
    xnco_mode_commit(1'b0, 240, 221, nc_hz);
    begin
      while (u_dut.xnco_exact === 1'b1) @(posedge clk);
      expect_coherent = 1'b0;
    end
  join
  check(u_dut.xnco_exact === 1'b0, "xnco_exact low in non-coherent mode");
  wait_clocks(128_000);
  check(u_dut.xnco_exact === 1'b0, "xnco_exact stays low in non-coherent mode");

  // back to coherent: exact again at the first apply
  expect_coherent = 1'b1;
  xnco_mode_commit(1'b1, 240, 221, nc_hz);
  apply_wait = cycle;
  while (u_dut.xnco_exact !== 1'b1) begin
    @(posedge clk);
    if (cycle - apply_wait > 4_096) break;
  end
  check(u_dut.xnco_exact === 1'b1, "xnco_exact high again after the first apply");
  $display("exact relation back %0d clocks after the commit", cycle - apply_wait);
  wait_clocks(128_000);
  expect_on = 1'b0;

  $display("downlink residual over the switches: %.5f to %.5f cycle (modulation %.4f cycle)",
           switch_residual.low, switch_residual.high, COH_SWITCH_TM_INDEX / TWO_PI);
  check(
      switch_residual.high - switch_residual.low <
            2.0 * COH_SWITCH_TM_INDEX / TWO_PI + COH_SWITCH_TOL_CYCLES,
      "downlink phase continuous across the mode switches");
  check(carrier_locked(), "carrier lock held");
endtask
