// transp_coh_switch and regen_coh_switch: coherent to non-coherent and back while ranging runs,
// in the transparent build with a 2 Mchip/s PN code and in the regenerative build with the
// six-component composite at 2 Mchip/s. About 1.23 M and 0.89 M clocks.

// Downlink carrier against the expected phase: M/N times the uplink NCO steps while coherent, the
// register word while non-coherent. The ranging signal swings the residual by at most the index
// either way, because rng_data is limited to +-2047.
bit transp_expect_on = 1'b0;
bit transp_expect_coherent = 1'b1;
real transp_expect_step = 0.0;
real transp_expect_phase = 0.0;
real transp_expect_last_up = 0.0;
stats_t transp_switch_residual;

always @(negedge clk) begin
  if (transp_expect_on) begin
    if (transp_expect_coherent)
      transp_expect_phase += $itor(RNG_M) / $itor(RNG_N) * (nco_unwrapped - transp_expect_last_up);
    else transp_expect_phase += transp_expect_step;
    transp_switch_residual =
        stats_add(transp_switch_residual, u_dac.phase_cycles - transp_expect_phase);
  end
  transp_expect_last_up = nco_unwrapped;
end

// Waits for xnco_exact to reach a level after a commit of the XNCO group, and returns the clocks.
task automatic transp_wait_exact(input logic level, input int max_clocks, output int clocks);
  clocks = 0;
  while (u_dut.xnco_exact !== level && clocks < max_clocks) begin
    @(posedge clk);
    clocks++;
  end
endtask

// The first apply after the return comes with the next loop word: one dump of 2^6 samples, the
// 15 clocks to cpll_freq_new and the 48-clock apply latency, plus the commit itself.
localparam int TRANSP_EXACT_MAX_CLOCKS = 512 + 15 + 48 + 64;

task automatic test_coh_switch_ranging();
  real up_hz;
  real nc_hz;
  longint fcw;
  real delay_before;
  real delay_after;
  real delay_back;
  real swing;
  int clocks;
  longint unsigned checks_before;
  set_watchdog(
      2_400_000 + TRANSP_HANDOVER_CLOCKS + TRANSP_SETTLE_CLOCKS * 3 + 3 * longint'(transp_record_clocks()) +
               200_000);
  if (BUILD == RBX_BUILD_REGEN) begin
    longint unsigned lock_clocks;
    rng_set_code(6, 2, 7, 11, 15, 19, 23, 2);
    rng_rate_settings(2.0e6);
    rng_start(60.0e3, 999.0, 1'b1);
    rng_wait_code_lock(longint'(4.0 * rng_window * FS_HZ / rng_chip_rate) + 200_000, lock_clocks);
    wait_clocks(longint'(10.0 / rng_wn * FS_HZ));
  end else begin
    rng_set_code(5, 7, 11, 15, 19, 23, 0, 1);
    rng_rate_settings(2.0e6);
    transp_start(60.0e3, 1'b1, RNG_DOWN_INDEX);
  end
  clear_flags();
  transp_measure_delay(0.0, "coherent", delay_before);

  // non-coherent word 200 Hz off the coherent downlink
  true_frequency(up_hz);
  nc_hz = up_hz * $itor(RNG_M) / $itor(RNG_N) + 200.0;
  fcw = u_ref.hz_to_fcw(nc_hz);
  transp_expect_step = $itor(fcw) / (2.0 ** RBX_NCO_W);
  transp_expect_phase = u_dac.phase_cycles;
  transp_expect_coherent = 1'b1;
  transp_switch_residual = stats_empty();
  transp_expect_on = 1'b1;
  wait_clocks(32_000);

  fork
    begin
      xnco_write(1'b1, 1'b0, RNG_M, RNG_N, nc_hz);
      commit(1 << RBX_GRP_XNCO, 4_000);
    end
    begin
      transp_wait_exact(1'b0, 8_000, clocks);
      check(u_dut.xnco_exact === 1'b0, "xnco_exact falls at the switch");
      transp_expect_coherent = 1'b0;
    end
  join
  wait_clocks(TRANSP_SETTLE_CLOCKS);
  transp_measure_delay(0.0, "non-coherent", delay_after);
  transp_check_running("non-coherent");

  // and back: exact again from the first apply
  fork
    begin
      xnco_write(1'b1, 1'b1, RNG_M, RNG_N, nc_hz);
      commit(1 << RBX_GRP_XNCO, 4_000);
    end
    begin
      transp_wait_exact(1'b1, 8_000, clocks);
      transp_expect_coherent = 1'b1;
    end
  join
  $display("xnco_exact back %0d clocks after the return was requested", clocks);
  check(u_dut.xnco_exact === 1'b1 && clocks <= TRANSP_EXACT_MAX_CLOCKS, $sformatf(
        "exact relation back within %0d clocks of the return (took %0d)",
        TRANSP_EXACT_MAX_CLOCKS,
        clocks
        ));
  checks_before = u_dut.u_turnaround_chk.check_count;
  wait_clocks(TRANSP_SETTLE_CLOCKS);
  check(u_dut.u_turnaround_chk.check_count - checks_before >= TRANSP_SETTLE_CLOCKS - 2,
        "turnaround relation checked in every clock after the return");
  transp_measure_delay(0.0, "coherent again", delay_back);
  transp_expect_on = 1'b0;

  swing = 2.0 * RNG_DOWN_INDEX / TWO_PI;
  $display(
      "RNG_RESULT %s delay %.3f / %.3f / %.3f ns, downlink residual %.5f to %.5f cycle (ranging swing %.4f)",
      test_name, delay_before, delay_after, delay_back, transp_switch_residual.low,
      transp_switch_residual.high, swing);
  check(transp_switch_residual.high - transp_switch_residual.low < swing + 0.01,
        "downlink phase continuous across the switches");
  check(
      delay_after - delay_before <= RNG_DELAY_TOL_NS && delay_before - delay_after <=
            RNG_DELAY_TOL_NS,
      "turnaround delay unchanged in non-coherent mode");
  check(
      delay_back - delay_before <= RNG_DELAY_TOL_NS && delay_before - delay_back <=
            RNG_DELAY_TOL_NS,
      "turnaround delay unchanged after the return");
  transp_check_running("after the switches");
  if (BUILD == RBX_BUILD_REGEN) begin
    logic [31:0] flags;
    read_flags(flags);
    check(!flags[RBX_FLAG_RDLL_LOSS], "no loss of code lock across the switches");
  end
endtask
