// dual_fade_switch (and its Doppler and path points), dual_fixed_switch, dual_switch_rows,
// dual_commits_after_switch, dual_hold_other: the reference switch while ranging in the regenerative
// build with two channels

task automatic switch_ranging_up(input real doppler_hz);
  longint unsigned clocks;
  rng_set_code(6, 2, 7, 11, 15, 19, 23, 2);
  rng_rate_settings(2.0e6);
  switch_start(doppler_hz);
  rng_wait_code_lock(rng_code_lock_clocks(), clocks);
  $display("code lock %0d clocks after both carrier locks", clocks);
endtask

// code lock and the chip-count checker across the switches since switch_watch_start
task automatic switch_check_chips(input longint unsigned checks_before, input longint unsigned since,
                                input string what);
  longint unsigned checks;
  checks = u_dut.u_rgen_chk.check_count - checks_before;
  if (switch_code_fall >= 0)
    $display("%s: code lock fell at clock %0d, first switch at %0d", what, switch_code_fall,
             switch_clock.size() > 0 ? switch_clock[0] : -1);
  check(switch_code_fall < 0, $sformatf("%s: code lock held across the switch", what));
  check(checks + 16 >= cycle - since, $sformatf(
        "%s: chip count checked in %0d of %0d clocks", what, checks, cycle - since));
endtask

// delay against the nominal plus the path difference of the active antenna
task automatic switch_check_delay(input real path_ns, input string what);
  real mean_ns;
  real spread_ns;
  real nominal;
  nominal = rng_nominal_clocks;
  rng_measure_delay(rng_record_clocks(), RNG_SEGMENTS, mean_ns, spread_ns);
  $display("RNG_RESULT %s %s: delay %.3f ns, nominal %.3f ns plus %.3f ns of path", test_name,
           what, mean_ns, nominal * RNG_CLOCK_NS, path_ns);
  rng_nominal_clocks = nominal + path_ns / RNG_CLOCK_NS;
  rng_check_nominal(mean_ns, what);
  rng_nominal_clocks = nominal;
endtask

// Doppler of dual_fade_switch (60 kHz) and of dual_fade_switch_m200k, _0 and _p200k. In
// dual_fade_switch_0_q channel 1's antenna lies a quarter clock further instead of 3 ns.
real fade_switch_doppler_hz;

function automatic bit fade_switch_point(input string name);
  case (name)
    "dual_fade_switch": fade_switch_doppler_hz = 60.0e3;
    "dual_fade_switch_m200k": fade_switch_doppler_hz = -200.0e3;
    "dual_fade_switch_0": fade_switch_doppler_hz = 0.0;
    "dual_fade_switch_p200k": fade_switch_doppler_hz = 200.0e3;
    "dual_fade_switch_0_q": begin
      fade_switch_doppler_hz = 0.0;
      switch_path_ns = RNG_CLOCK_NS / 4.0;
    end
    default: return 1'b0;
  endcase
  return 1'b1;
endfunction

task automatic test_dual_fade_switch(input real doppler_hz);
  longint unsigned turn_before;
  longint unsigned chips_before;
  longint unsigned since;
  real baseline;
  logic [31:0] flags;
  set_watchdog(3_000_000);
  switch_ranging_up(doppler_hz);
  switch_policy_commit(RBX_REF_MODE_AUTO, 1'b0);
  switch_ref_check(1'b0, 0, "automatic policy with both channels in lock");
  wait_clocks(rng_settle_clocks());

  // Channel 0's noise starts here and channel 1 stays clean, so the fade takes channel 0 to
  // 48 dBHz, below the lock floor.
  u_gen.set_noise(1, -300.0);
  u_gen.set_cn0(SWITCH_NOISE_CN0);
  cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_AMP_FLOOR, 32'(amp_floor_for(SWITCH_FADED_AMP_FLOOR)));
  commit(1 << RBX_GRP_CPLL, 4000);
  wait_clocks(8192);
  check(carrier_locked(), "channel 0 in lock with its noise and the lower amplitude floor");
  clear_flags();
  switch_watch_start($itor(RNG_M) / $itor(RNG_N));
  wait_clocks(32_768);
  baseline = switch_step_max;
  turn_before = u_dut.u_turnaround_chk.fail_count;
  chips_before = u_dut.u_rgen_chk.check_count;
  since = cycle;

  u_gen.set_fade(0, SWITCH_FADE_DB, SWITCH_FADE_S);
  switch_wait(1, SWITCH_WAIT_MAX, "fade of channel 0");
  check(switch_to[0] == 1'b1, "the reference moves to channel 1");
  switch_check_continuity(0, baseline, "fade of channel 0");
  switch_check_exact(0, 48, SWITCH_EXACT_MAX_CLOCKS, "fade of channel 0");
  check(u_dut.u_turnaround_chk.fail_count == turn_before, "turnaround relation never broken");
  switch_check_chips(chips_before, since, "fade of channel 0");
  switch_check_residual("fade of channel 0");
  switch_ref_check(1'b1, 1, "after the fade");
  read_flags(flags);
  check(flags[RBX_FLAG_REF_CHANGE], "FLAGS.REF_CHANGE set by the switch");

  wait_clocks(rng_settle_clocks());
  switch_check_delay(switch_path_ns, "after the switch");
  switch_watch = 1'b0;
  rng_check_locked("after the switch");
  switch_ref_check(1'b1, 1, "at the end");
endtask

task automatic test_dual_fixed_switch();
  longint unsigned chips_before;
  longint unsigned since;
  real baseline;
  set_watchdog(2_000_000);
  switch_ranging_up(-80.0e3);
  wait_clocks(rng_settle_clocks());
  clear_flags();
  switch_watch_start($itor(RNG_M) / $itor(RNG_N));
  wait_clocks(32_768);
  baseline = switch_step_max;
  chips_before = u_dut.u_rgen_chk.check_count;
  since = cycle;

  switch_policy_commit(RBX_REF_MODE_CH1, 1'b0);
  switch_wait(1, 256, "commit of channel 1");
  check(switch_to[0] == 1'b1, "the reference moves to channel 1");
  check(switch_clock[0] == switch_commit_clock + 2, $sformatf(
        "switch clock %0d, 2 clocks after the COMMIT access at %0d", switch_clock[0],
        switch_commit_clock));
  switch_check_continuity(0, baseline, "commit of channel 1");
  switch_check_exact(0, 48, SWITCH_EXACT_MAX_CLOCKS, "commit of channel 1");
  switch_ref_check(1'b1, 1, "fixed policy of channel 1");
  wait_clocks(32_768);

  switch_policy_commit(RBX_REF_MODE_CH0, 1'b0);
  switch_wait(2, 256, "commit of channel 0");
  check(switch_to[1] == 1'b0, "the reference returns to channel 0");
  switch_check_continuity(1, baseline, "commit of channel 0");
  switch_check_exact(1, 48, SWITCH_EXACT_MAX_CLOCKS, "commit of channel 0");
  switch_ref_check(1'b0, 2, "fixed policy of channel 0");
  switch_check_chips(chips_before, since, "both switches");
  switch_check_residual("both switches");
  switch_watch = 1'b0;
  rng_check_locked("after the switches");
endtask

task automatic test_dual_switch_rows();
  set_watchdog(1_500_000);
  switch_ranging_up(150.0e3);
  clear_flags();
  switch_watch_start(0.0);
  switch_turnaround_rows();
  switch_watch = 1'b0;
endtask

// Rows T15, T13 and T14 of the turnaround table under the fixed policy, from channel 0 as the
// reference. The writes go back to back, two clocks apart.
task automatic switch_turnaround_rows();
  logic [RBX_APB_AW-1:0] addr[$];
  logic [31:0] data[$];
  int idle[$];
  bit err;
  int k;
  switch_expect_on = 1'b0;

  // T15: a second switch four clocks after the first, before any load
  k = switch_clock.size();
  addr = '{u_ref.cfg_addr(RBX_BLK_REF, RBX_REF_W_POLICY), 13'(RBX_SYS_COMMIT),
           u_ref.cfg_addr(RBX_BLK_REF, RBX_REF_W_POLICY), 13'(RBX_SYS_COMMIT)};
  data = '{32'(RBX_REF_MODE_CH1), 32'd1 << RBX_GRP_REF, 32'(RBX_REF_MODE_CH0),
           32'd1 << RBX_GRP_REF};
  idle = '{0, 0, 0, 0};
  u_apb.write_burst(addr, data, idle, err);
  check(!err, "T15: policy words and commits accepted back to back");
  switch_wait(k + 2, 256, "T15, second switch");
  check(switch_to[k] == 1'b1 && switch_to[k+1] == 1'b0 && switch_clock[k+1] - switch_clock[k] == 4,
        $sformatf("T15: switches to channel 1 in clock %0d and back in %0d", switch_clock[k],
                  switch_clock[k+1]));
  check(switch_exact_rise[k] < 0, "T15: no load for the first switch");
  switch_check_exact(k + 1, 48, SWITCH_EXACT_MAX_CLOCKS, "T15, second switch");

  // T13: an M/N commit made after the switch and before the new reference's first word waits
  // for that word and is taken in its clock
  k = switch_clock.size();
  addr = '{u_ref.cfg_addr(RBX_BLK_REF, RBX_REF_W_POLICY), 13'(RBX_SYS_COMMIT),
           u_ref.cfg_addr(RBX_BLK_XNCO, RBX_XNCO_W_M), u_ref.cfg_addr(RBX_BLK_XNCO, RBX_XNCO_W_N),
           13'(RBX_SYS_COMMIT)};
  data = '{32'(RBX_REF_MODE_CH1), 32'd1 << RBX_GRP_REF, 32'd880, 32'd749, 32'd1 << RBX_GRP_XNCO};
  idle = '{0, 0, 0, 0, 0};
  u_apb.write_burst(addr, data, idle, err);
  check(!err, "T13: policy, M, N and commits accepted back to back");
  switch_wait(k + 1, 256, "T13");
  switch_check_exact(k, 48, SWITCH_EXACT_MAX_CLOCKS, "T13");
  $display("T13: M/N taken in clock %0d, %0d clocks after the switch, EXACT %0d clocks after the take",
           switch_m_clock, switch_m_clock - switch_clock[k], switch_exact_rise[k] - switch_m_clock);
  check(u_dut.xnco_m == 12'd880 && u_dut.xnco_n == 12'd749, "T13: M/N 880/749 in use");
  check(switch_m_clock > switch_clock[k] && switch_exact_rise[k] - switch_m_clock == 48, $sformatf(
        "T13: M/N taken %0d clocks after the switch and loaded 48 clocks after the take (%0d)",
        switch_m_clock - switch_clock[k], switch_exact_rise[k] - switch_m_clock));
  rng_check_locked("T15 and T13");

  // T14: a switch to a channel held in reset divides its word in use at once
  k = switch_clock.size();
  chan_reset_write(2'b01);
  switch_policy_commit(RBX_REF_MODE_CH0, 1'b0);
  switch_wait(k + 1, 256, "T14, switch to the held channel 0");
  check(switch_to[k] == 1'b0, "T14: the fixed policy moves the reference to the held channel");
  switch_check_exact(k, 24, 26, "T14");
  chan_reset_write(2'b00);
endtask

// After a switch and the relock of the preferred channel, commits of other groups leave the
// reference where it is, and only a commit of the policy group takes the policy again.
task automatic test_dual_commits_after_switch();
  longint unsigned clocks;
  real up_hz;
  real nc_hz;
  int rise;
  set_watchdog(3_000_000);
  switch_ranging_up(40.0e3);
  switch_policy_commit(RBX_REF_MODE_AUTO, 1'b0);
  switch_ref_check(1'b0, 0, "automatic policy with both channels in lock");
  wait_clocks(rng_settle_clocks());
  switch_watch_start(0.0);

  // channel 0 held and released: the reference moves and stays
  chan_reset_write(2'b01);
  switch_wait(1, 256, "channel reset of channel 0");
  check(switch_clock[0] == switch_chan_reset_clock + 3, $sformatf(
        "switch clock %0d, 3 clocks after the CHAN_RESET access at %0d", switch_clock[0],
        switch_chan_reset_clock));
  check(switch_exact_first_low == switch_chan_reset_clock + 2, $sformatf(
        "T16: EXACT low from clock %0d, the first held clock, 2 after the CHAN_RESET access in %0d",
        switch_exact_first_low, switch_chan_reset_clock));
  switch_ref_check(1'b1, 1, "channel 0 held");
  chan_reset_write(2'b00);
  switch_wait_locks(1'b1, 1'b1, 1_400_000, "channel 0 released");
  switch_ref_check(1'b1, 1, "channel 0 in lock again (non-revertive)");
  rng_wait_code_lock(rng_code_lock_clocks(), clocks);
  clear_flags();

  // a mode change, then back to coherent mode with a new M and N
  true_frequency(up_hz);
  nc_hz = up_hz * $itor(RNG_M) / $itor(RNG_N) + 200.0;
  xnco_write(1'b1, 1'b0, RNG_M, RNG_N, nc_hz);
  commit(1 << RBX_GRP_XNCO, 4_000);
  wait_clocks(4096);
  check(u_dut.xnco_exact === 1'b0, "EXACT low in non-coherent mode");
  switch_ref_check(1'b1, 1, "after the commit into non-coherent mode");
  xnco_write(1'b1, 1'b1, 880, 749, nc_hz);
  commit(1 << RBX_GRP_XNCO, 4_000);
  rise = 0;
  switch_wait_exact(1'b1, 8_000, rise);
  check(u_dut.xnco_exact === 1'b1 && u_dut.xnco_m == 12'd880 && u_dut.xnco_n == 12'd749,
        $sformatf("EXACT back with M/N 880/749 %0d clocks after the commit", rise));
  wait_clocks(16_384);
  switch_ref_check(1'b1, 1, "after the commit of M/N 880/749");
  rng_check_locked("after the turnaround commits");

  // the policy group itself
  switch_policy_commit(RBX_REF_MODE_AUTO, 1'b0);
  switch_wait(2, 256, "commit of the policy group");
  check(switch_to[1] == 1'b0, "the policy commit returns the reference to channel 0");
  check(switch_clock[1] == switch_commit_clock + 2, $sformatf(
        "switch clock %0d, 2 clocks after the COMMIT access at %0d", switch_clock[1],
        switch_commit_clock));
  switch_check_exact(1, 48, SWITCH_EXACT_MAX_CLOCKS, "commit of the policy group");
  switch_ref_check(1'b0, 2, "after the commit of the policy group");
  switch_watch = 1'b0;
endtask

// Channel 1 held while channel 0 is the reference. Both streams normally carry their samples on
// the same clocks, so only a held channel shows which channel's valid the ranging units take.
// The DLL coasts on its carrier aid through a gap of that length, so the samples are counted.
bit hold_other_watch = 1'b0;
int hold_other_taken = 0;
int hold_other_missed = 0;

always @(posedge clk) begin
  if (hold_other_watch && u_dut.rx0_wo_valid === 1'b1) begin
    if (u_dut.wo_valid === 1'b1) hold_other_taken++;
    else hold_other_missed++;
  end
end

task automatic test_dual_hold_other();
  longint unsigned turn_before;
  longint unsigned chips_before;
  longint unsigned since;
  set_watchdog(1_000_000);
  switch_ranging_up(-40.0e3);
  clear_flags();
  switch_watch_start($itor(RNG_M) / $itor(RNG_N));
  wait_clocks(8192);
  turn_before = u_dut.u_turnaround_chk.fail_count;
  chips_before = u_dut.u_rgen_chk.check_count;
  since = cycle;

  chan_reset_write(2'b10);
  hold_other_watch = 1'b1;
  wait_clocks(65_536);
  hold_other_watch = 1'b0;
  $display("channel 1 held: %0d of channel 0's samples reached the ranging units, %0d did not",
           hold_other_taken, hold_other_missed);
  check(hold_other_missed == 0 && hold_other_taken >= 8000,
        "the ranging units take every sample of channel 0 while channel 1 is held");
  check(switch_clock.size() == 0, "the reference stays on channel 0 while channel 1 is held");
  check(u_dut.xnco_exact === 1'b1, "EXACT held while channel 1 is held");
  check(u_dut.u_turnaround_chk.fail_count == turn_before, "turnaround relation never broken");
  switch_check_chips(chips_before, since, "channel 1 held");
  switch_check_residual("channel 1 held");
  rng_check_locked("channel 1 held");

  chan_reset_write(2'b00);
  wait_clocks(8192);
  switch_watch = 1'b0;
  rng_check_locked("after channel 1's release");
endtask
