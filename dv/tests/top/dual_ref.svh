// dual_startup_blocked, dual_both_loss, dual_relock_stays: the automatic reference policy
// preferring channel 0, with antennas blocked and returned (0.36e6 to 2.0e6 clocks each)

// both carrier loops on one clean uplink, the policy committed before them
task automatic dual_ref_up(input bit antenna0, input bit antenna1);
  cpll_setup_t carrier;
  start_up();
  check(CHANNELS == 2, "built with two channels");
  uplink_carrier(DUAL_UPLINK_AMP, DUAL_OFFSET_HZ, 0.0, DUAL_UPLINK_CN0);
  dual_paths();
  u_gen.set_antenna(0, antenna0);
  u_gen.set_antenna(1, antenna1);
  ref_policy(RBX_REF_MODE_AUTO, 1'b0);
  clear_flags();
  reg_write(RBX_SYS_IRQ_EN, 32'd1 << RBX_FLAG_REF_CHANGE);
  carrier = dual_cpll_setup(DUAL_OFFSET_HZ + 100.0, DUAL_UPLINK_AMP);
  dual_carrier_up(0, carrier);
  dual_carrier_up(1, carrier);
endtask

// FLAGS.REF_CHANGE and irq as expected, then cleared
task automatic dual_ref_flag(input bit expected, input string what);
  logic [31:0] flags;
  read_flags(flags);
  check(flags[RBX_FLAG_REF_CHANGE] == expected && (irq === expected), $sformatf(
        "%s: FLAGS 0x%08h, irq %b, REF_CHANGE %0d expected", what, flags, irq, expected));
  clear_flags();
endtask

// After channel lock rises on STATE, the next read must show the reference on it.
task automatic dual_ref_follow(input int channel, input int changes, input string what,
                               output ref_state_t s);
  longint unsigned clocks;
  ref_wait_lock(channel, 1'b1, DUAL_LOCK_MAX, clocks, s);
  $display("%s: channel %0d in lock after %0d clocks (%s)", what, channel, clocks, ref_text(s));
  ref_read(s);
  ref_expect(s, channel[0], changes, what);
endtask

task automatic test_dual_startup_blocked();
  ref_state_t s;
  set_watchdog(1_500_000);
  dual_ref_up(1'b0, 1'b1);
  ref_read(s);
  ref_expect(s, 1'b0, 0, "start-up with neither in lock");
  check(s.mode == 2 && !s.pref, $sformatf("policy in use: %s", ref_text(s)));

  dual_ref_follow(1, 1, "antenna 0 blocked", s);
  check(!s.lock0, "channel 0 stays out of lock");
  dual_ref_flag(1'b1, "move to channel 1");
  wait_clocks(100_000);
  ref_read(s);
  ref_expect(s, 1'b1, 1, "100,000 clocks later");
  check(!s.lock0 && s.lock1, $sformatf("locks: %s", ref_text(s)));
  dual_ref_flag(1'b0, "no further change");
endtask

task automatic test_dual_both_loss();
  ref_state_t s;
  longint unsigned clocks;
  set_watchdog(2_500_000);
  dual_ref_up(1'b1, 1'b1);

  // both lock, the reference stays on the preferred channel
  ref_wait_lock(0, 1'b1, DUAL_LOCK_MAX, clocks, s);
  ref_wait_lock(1, 1'b1, DUAL_LOCK_MAX, clocks, s);
  ref_read(s);
  ref_expect(s, 1'b0, 0, "both in lock");
  dual_ref_flag(1'b0, "both in lock");

  // Both lost, channel 1 first: the active channel 0 keeps its lock while channel 1 goes,
  // and then there is no channel to move to. Blocking both at once would leave the order to
  // the lock windows.
  u_gen.set_antenna(1, 1'b0);
  ref_wait_lock(1, 1'b0, DUAL_LOSS_MAX, clocks, s);
  ref_expect(s, 1'b0, 0, "channel 1 lost");
  u_gen.set_antenna(0, 1'b0);
  ref_wait_lock(0, 1'b0, DUAL_LOSS_MAX, clocks, s);
  wait_clocks(1000);
  ref_read(s);
  $display("both out of lock (%s)", ref_text(s));
  check(!s.lock0 && !s.lock1, $sformatf("both out of lock: %s", ref_text(s)));
  ref_expect(s, 1'b0, 0, "both lost");
  dual_ref_flag(1'b0, "both lost");

  // channel 1 returns first
  u_gen.set_antenna(1, 1'b1);
  dual_ref_follow(1, 1, "channel 1 back first", s);
  check(!s.lock0, "channel 0 still out of lock");
  dual_ref_flag(1'b1, "move to channel 1");

  // channel 0 back later, the reference stays
  u_gen.set_antenna(0, 1'b1);
  ref_wait_lock(0, 1'b1, DUAL_LOCK_MAX, clocks, s);
  wait_clocks(50_000);
  ref_read(s);
  ref_expect(s, 1'b1, 1, "channel 0 back as well");
  dual_ref_flag(1'b0, "channel 0 back as well");
endtask

task automatic test_dual_relock_stays();
  ref_state_t s;
  longint unsigned clocks;
  set_watchdog(2_500_000);
  dual_ref_up(1'b1, 1'b1);
  ref_wait_lock(0, 1'b1, DUAL_LOCK_MAX, clocks, s);
  ref_wait_lock(1, 1'b1, DUAL_LOCK_MAX, clocks, s);
  ref_read(s);
  ref_expect(s, 1'b0, 0, "both in lock");

  // antenna 0 blocked: the reference moves when channel 0 loses lock
  u_gen.set_antenna(0, 1'b0);
  ref_wait_lock(0, 1'b0, DUAL_LOSS_MAX, clocks, s);
  $display("channel 0 out of lock after %0d clocks", clocks);
  ref_read(s);
  ref_expect(s, 1'b1, 1, "channel 0 lost");
  check(s.lock1, "channel 1 held its lock");
  dual_ref_flag(1'b1, "move to channel 1");

  // channel 0 relocks, and the reference stays on channel 1 for two lock windows and more
  u_gen.set_antenna(0, 1'b1);
  ref_wait_lock(0, 1'b1, DUAL_LOCK_MAX, clocks, s);
  $display("channel 0 back in lock after %0d clocks", clocks);
  ref_expect(s, 1'b1, 1, "channel 0 relocked");
  wait_clocks(300_000);
  ref_read(s);
  ref_expect(s, 1'b1, 1, "300,000 clocks after the relock");
  check(s.lock0 && s.lock1, $sformatf("both in lock: %s", ref_text(s)));
  dual_ref_flag(1'b0, "no change back");
endtask
