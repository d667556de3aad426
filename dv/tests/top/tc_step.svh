// tc_signal_step: a 20 dB signal step up and back down while bits flow, with the AGC closed
// 2.0e6 clocks.

localparam real TC_STEP_LOW_AMP = 0.02;
localparam real TC_STEP_LOW_CN0 = 72.0;

task automatic test_tc_signal_step();
  cpll_setup_t carrier;
  tcd_setup_t tc;
  longint unsigned clocks;
  logic [31:0] flags;
  logic [31:0] word;
  real agc_carrier_fs;
  set_watchdog(4_000_000);
  start_up();

  // fixed noise floor: C/N0 moves with the signal, from 22.9 dB Eb/N0 to 42.9 dB
  u_adc.set_vga(AGC_STEP_DB, AGC_VGA_DELAY, 1.0, AGC_VGA_OFFSET_DB);
  uplink_carrier(TC_STEP_LOW_AMP, 25.0e3, 0.0, TC_STEP_LOW_CN0);
  u_gen.set_rf(TC_RF_HZ);
  u_gen.set_tc(TC_INDEX_RAD, TC_STREAM_SC_HZ, TC_STREAM_RATE, 0);
  $display("Eb/N0 %.2f dB before the step", u_ref.tc_ebn0_db(TC_STEP_LOW_CN0, TC_INDEX_RAD,
                                                             TC_STREAM_RATE));

  // The AGC holds the total amplitude at 4096 of 8191, and the residual carrier is J0 of that.
  agc_carrier_fs = 4096.0 / (2.0 * 8191.0);
  carrier = tc_cpll_setup(25.0e3 + 100.0, agc_carrier_fs);
  agc_write(1'b1, AGC_STEP_DB, AGC_INIT_WORD, 5, 1, AGC_SETPOINT, AGC_COMP_DELAY, 4, 12.0);
  tc = tcd_default(TC_STREAM_SC_HZ, TC_STREAM_RATE);
  ddc_enable();
  cpll_write(carrier);
  tcd_write(tc, 1'b1);
  u_tc.set_bit_period(u_ref.tc_bit_clocks(TC_STREAM_RATE));
  u_tc.content_check = 1'b1;
  commit((1 << RBX_GRP_DDC) | (1 << RBX_GRP_AGC) | (1 << RBX_GRP_CPLL) | (1 << RBX_GRP_TCD), 2000);
  tc_serial_base = u_tc.serial_bits.size();
  wait_lock(TC_CARRIER_LOCK_MAX, clocks);
  $display("carrier lock after %0d clocks", clocks);
  tc_wait_bit_lock(1_000_000, clocks);
  $display("bit lock %0d clocks after carrier lock", clocks);
  tc_wait_bits(200, 600_000);
  clear_flags();
  tc_lock_watch = 1'b1;

  // up 20 dB, then back down, each with 300 bits after it
  u_gen.set_carrier(10.0 * TC_STEP_LOW_AMP, 25.0e3, 0.0);
  u_gen.set_cn0(TC_STEP_LOW_CN0 + 20.0);
  tc_wait_bits(300, 800_000);
  u_gen.set_carrier(TC_STEP_LOW_AMP, 25.0e3, 0.0);
  u_gen.set_cn0(TC_STEP_LOW_CN0);
  tc_wait_bits(300, 800_000);
  tc_lock_watch = 1'b0;

  check(tc_lock_drops == 0, "bit lock held through both steps");
  check(carrier_locked(), "carrier lock held through both steps");
  read_flags(flags);
  check(!flags[RBX_FLAG_TCD_LOSS], "no FLAGS.TCD_LOSS");
  check(!flags[RBX_FLAG_CPLL_LOSS], "no FLAGS.CPLL_LOSS");
  check(!flags[RBX_FLAG_TCD_SAT], "no FLAGS.TCD_SAT");
  stat_read(RBX_BLK_TCD, RBX_TCD_S_EVENTS, word);
  check(word[15:8] == 8'd0, "no bit-lock loss event");
  tc_check_bits_word(u_ref.tc_bit_clocks(TC_STREAM_RATE));
  tc_drain(1000);
  tc_stream_checks(0);
endtask
