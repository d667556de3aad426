// lock_mod_d3 and lock_low_snr: lock under modulation and at low loop SNR
// lock_mod_d3 9.0e5 clocks, lock_low_snr 1.7e6 clocks.

localparam longint unsigned LOCK_TIME_MAX = 1_920_000;  // 30 ms

task automatic check_lock_holds(input longint unsigned clocks);
  logic [31:0] flags;
  clear_flags();
  for (longint unsigned k = 0; k < clocks; k++) begin
    @(posedge clk);
    if (!carrier_locked()) begin
      check(1'b0, $sformatf("lock lost %0d clocks after it was declared", k));
      break;
    end
  end
  read_flags(flags);
  check(!flags[RBX_FLAG_CPLL_LOSS], "no loss-of-lock flag");
  check(!flags[RBX_FLAG_CPLL_FALSE_LOCK], "no false-lock flag");
endtask

task automatic test_lock_mod_d3();
  cpll_setup_t setup;
  longint unsigned lock_clocks;
  set_watchdog(2_600_000);
  start_up();
  uplink_carrier(0.5, 37.0e3, 0.0, 999.0);
  u_gen.set_ranging(0.7, 100.0e3, 1);
  u_gen.set_tc(1.3, 16.0e3, 1000.0, 0);

  ddc_enable();
  setup = cpll_default(37.0e3 + 200.0);
  setup.wide_d = 3;
  setup.track_d = 3;
  setup.track_bl_hz = 1000.0;
  cpll_write(setup);
  commit((1 << RBX_GRP_DDC) | (1 << RBX_GRP_CPLL), 2000);

  wait_lock(LOCK_TIME_MAX, lock_clocks);
  $display("lock at d = 3 under ranging and TC after %0d clocks", lock_clocks);
  check_lock_holds(640_000);
endtask

task automatic test_lock_low_snr();
  cpll_setup_t setup;
  longint unsigned lock_clocks;
  real cn0;
  real amp;
  set_watchdog(3_000_000);
  start_up();
  cn0 = u_ref.cn0_for_loop_snr(10.0, 300.0);
  amp = uplink_amp_for_cn0(cn0, 0.2);
  $display("loop SNR 10 dB at 300 Hz: C/N0 %.2f dBHz, carrier %.5f of full scale", cn0, amp);
  uplink_carrier(amp, -55.0e3, 10.0e3, cn0);

  ddc_enable();
  setup = cpll_default(-55.0e3 + 50.0);
  setup.wide_bl_hz = 300.0;
  setup.wide_d = 6;
  setup.track_bl_hz = 300.0;
  setup.track_d = 6;
  setup.lock_win = 15;
  setup.amp_floor = amp_floor_for(amp);
  setup.loss_count = 8;
  cpll_write(setup);
  commit((1 << RBX_GRP_DDC) | (1 << RBX_GRP_CPLL), 2000);

  wait_lock(LOCK_TIME_MAX, lock_clocks);
  $display("lock at loop SNR 10 dB after %0d clocks", lock_clocks);
  check_lock_holds(640_000);
endtask
