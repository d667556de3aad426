// dual_lock_cmd: both channels lock and deliver commands at once (about 1.0e6 clocks)
// dual_step_20db: a 20 dB step on channel 1 while both carry commands (about 1.7e6 clocks)

task automatic dual_uplink(input real amp, input real cn0_dbhz);
  uplink_carrier(amp, DUAL_OFFSET_HZ, 0.0, cn0_dbhz);
  u_gen.set_rf(TC_RF_HZ);
  u_gen.set_tc(TC_INDEX_RAD, DUAL_SC_HZ, DUAL_BIT_RATE, 0);
  dual_paths();
  $display("uplink: %.0f Hz, amplitude %.4f, C/N0 %.2f dBHz, Eb/N0 %.2f dB on channel 0", DUAL_OFFSET_HZ,
           amp, cn0_dbhz, u_ref.tc_ebn0_db(cn0_dbhz, TC_INDEX_RAD, DUAL_BIT_RATE));
endtask

task automatic test_dual_lock_cmd();
  real amp;
  cpll_setup_t carrier;
  tcd_setup_t tc;
  longint unsigned clocks;
  int base0;
  int base1;
  logic [31:0] flags;
  set_watchdog(3_000_000);
  start_up();
  check(CHANNELS == 2, "built with two channels");

  amp = uplink_amp_for_cn0(DUAL_CN0, TC_NOISE_RMS);
  if (amp > 0.3) amp = 0.3;
  dual_uplink(amp, DUAL_CN0);
  carrier = tc_cpll_setup(DUAL_OFFSET_HZ + 100.0, amp);
  tc = tcd_default(DUAL_SC_HZ, DUAL_BIT_RATE);
  dual_tc_up(0, carrier, tc);
  dual_tc_up(1, carrier, tc);
  base0 = u_tc.serial_bits.size();
  base1 = u_tc1.serial_bits.size();

  dual_wait_bit_lock(1_500_000, clocks);
  $display("bit lock on both channels after %0d clocks", clocks);
  dual_lock_watch = 1'b1;
  dual_wait_bits(300, 1_000_000);
  dual_lock_watch = 1'b0;
  check(dual_lock_drops[0] == 0 && dual_lock_drops[1] == 0, $sformatf(
        "bit lock held (%0d and %0d clocks low)", dual_lock_drops[0], dual_lock_drops[1]));

  for (int channel = 0; channel < 2; channel++) begin
    bit locked;
    rx_carrier_locked(channel, locked);
    check(locked, $sformatf("channel %0d carrier lock held", channel));
    rx_read_flags(channel, flags);
    check(flags[RBX_FLAG_TCD_LOCK] && !flags[RBX_FLAG_TCD_LOSS] && !flags[RBX_FLAG_CPLL_LOSS],
          $sformatf("channel %0d FLAGS 0x%08h: TCD_LOCK, no loss", channel, flags));
  end
  dual_check_bits_word(0, base0);
  dual_check_bits_word(1, base1);
  dual_drain(1000);
  dual_stream_checks(1);
endtask

task automatic test_dual_step_20db();
  cpll_setup_t carrier;
  tcd_setup_t tc;
  longint unsigned clocks;
  logic [31:0] flags;
  real agc_carrier_fs;
  set_watchdog(4_000_000);
  start_up();
  check(CHANNELS == 2, "built with two channels");

  // fixed noise floor on both antennas, so channel 1's C/N0 moves with its step
  u_adc.set_vga(AGC_STEP_DB, AGC_VGA_DELAY, 1.0, AGC_VGA_OFFSET_DB);
  u_adc1.set_vga(AGC_STEP_DB, AGC_VGA_DELAY, 1.0, AGC_VGA_OFFSET_DB);
  dual_uplink(0.02, 72.0);

  // Both AGCs hold the total amplitude at 4096 of 8191, and the residual carrier is J0 of that.
  agc_carrier_fs = 4096.0 / (2.0 * 8191.0);
  carrier = tc_cpll_setup(DUAL_OFFSET_HZ + 100.0, agc_carrier_fs);
  tc = tcd_default(DUAL_SC_HZ, DUAL_BIT_RATE);
  for (int channel = 0; channel < 2; channel++) begin
    rx_page = channel[0];
    agc_write(1'b1, AGC_STEP_DB, AGC_INIT_WORD, 5, 1, AGC_SETPOINT, AGC_COMP_DELAY, 4, 12.0);
    commit(1 << RBX_GRP_AGC, 2000);
    rx_page = 1'b0;
    dual_tc_up(channel, carrier, tc);
  end

  dual_wait_bit_lock(1_500_000, clocks);
  $display("bit lock on both channels after %0d clocks", clocks);
  dual_wait_bits(150, 500_000);
  for (int channel = 0; channel < 2; channel++) begin
    rx_page = channel[0];
    clear_flags();
    rx_page = 1'b0;
  end
  dual_lock_watch = 1'b1;

  // channel 1 up 20 dB and back, 250 bits after each step
  u_gen.set_fade(1, DUAL_GAIN1_DB + 20.0, 0.0);
  dual_wait_bits(250, 700_000);
  u_gen.set_fade(1, DUAL_GAIN1_DB, 0.0);
  dual_wait_bits(250, 700_000);
  dual_lock_watch = 1'b0;

  check(dual_lock_drops[0] == 0 && dual_lock_drops[1] == 0, $sformatf(
        "bit lock held through both steps (%0d and %0d clocks low)", dual_lock_drops[0],
        dual_lock_drops[1]));
  for (int channel = 0; channel < 2; channel++) begin
    bit locked;
    rx_carrier_locked(channel, locked);
    check(locked, $sformatf("channel %0d carrier lock held", channel));
    rx_read_flags(channel, flags);
    check(!flags[RBX_FLAG_TCD_LOSS] && !flags[RBX_FLAG_CPLL_LOSS] && !flags[RBX_FLAG_TCD_SAT],
          $sformatf("channel %0d FLAGS 0x%08h: no loss, no TCD_SAT", channel, flags));
  end
  dual_drain(1000);
  dual_stream_checks(1);
endtask
