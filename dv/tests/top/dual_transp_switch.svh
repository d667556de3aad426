// dual_transp_switch: the reference switch in the transparent build with two channels, channel
// 0's antenna blocked while the turnaround runs

task automatic test_dual_transp_switch();
  real baseline;
  real delay_ns;
  set_watchdog(3_500_000);
  rng_set_code(5, 7, 11, 15, 19, 23, 0, 1);
  rng_rate_settings(2.0e6);
  transp_loop_settings(2.0e6);
  switch_start(60.0e3);
  transp_wait_track_set(transp_handover_clocks);
  rx_page = 1'b1;
  transp_wait_track_set(transp_handover_clocks);
  rx_page = 1'b0;
  wait_clocks(transp_track_settle);
  switch_policy_commit(RBX_REF_MODE_AUTO, 1'b0);
  switch_ref_check(1'b0, 0, "automatic policy with both channels in lock");
  clear_flags();
  switch_watch_start($itor(RNG_M) / $itor(RNG_N));
  wait_clocks(32_768);
  baseline = switch_step_max;

  u_gen.set_antenna(0, 1'b0);
  switch_wait(1, SWITCH_WAIT_MAX, "antenna of channel 0 blocked");
  check(switch_to[0] == 1'b1, "the reference moves to channel 1");
  switch_check_continuity(0, baseline, "antenna of channel 0 blocked");
  switch_check_exact(0, 48, SWITCH_EXACT_MAX_CLOCKS, "antenna of channel 0 blocked");
  switch_check_residual("antenna of channel 0 blocked");
  switch_ref_check(1'b1, 1, "after the block");
  switch_watch = 1'b0;

  // the turnaround now carries channel 1's baseband, 3 ns later
  wait_clocks(TRANSP_SETTLE_CLOCKS);
  rng_nominal_clocks = TRANSP_NOMINAL_CLOCKS + SWITCH_PATH_NS / RNG_CLOCK_NS;
  transp_measure_delay(0.0, "after the switch, nominal plus the path difference", delay_ns);
  transp_check_running("after the switch");
endtask
