// tc_serial_rule, tc_serial_presetn: serial output phases under the acquisition DTTL and a cut
// by the register-file reset
// tc_serial_rule and tc_serial_presetn 1.2e6 clocks each.

task automatic test_tc_serial_rule();
  real amp;
  real cn0;
  cpll_setup_t carrier;
  longint unsigned clocks;
  set_watchdog(2_500_000);
  start_up();
  cn0 = u_ref.tc_cn0_for_ebn0(9.0, TC_INDEX_RAD, 32.0e3);
  tc_uplink(20.0e3, 0.0, cn0, 64.0e3, 32.0e3, 0, amp);
  carrier = tc_cpll_setup(20.0e3 + 100.0, amp);
  ddc_enable();
  cpll_write(carrier);
  commit((1 << RBX_GRP_DDC) | (1 << RBX_GRP_CPLL), 2000);
  wait_lock(TC_CARRIER_LOCK_MAX, clocks);
  $display("carrier lock after %0d clocks", clocks);

  tc_acq_group_write(4, 1'b1);
  u_tc.set_bit_period(u_ref.tc_bit_clocks(32.0e3));
  u_tc.content_check = 1'b1;
  commit(1 << RBX_GRP_TCD, 2000);
  tc_serial_base = u_tc.serial_bits.size();
  tc_wait_bit_lock(400_000, clocks);
  $display("bit lock %0d clocks after the commit", clocks);

  // The DTTL's proportional term moves the symbol clock by about a percent at 9 dB, so some
  // halves come out shorter than the committed rate's.
  tc_wait_bits(400, 900_000);
  $display("serial checker: %0d high and %0d low phases, %0d exact, shortest %0d and %0d clocks",
           u_dut.u_tc_serial_chk.high_checked, u_dut.u_tc_serial_chk.low_checked,
           u_dut.u_tc_serial_chk.exact_checked, u_dut.u_tc_serial_chk.shortest_high,
           u_dut.u_tc_serial_chk.shortest_low);
  check(u_dut.u_tc_serial_chk.exact_checked >= 700, "the serial checker compared the phases with the symbol clock");
  // At 9 dB with the wide loops a bit error in a few thousand is expected, and this test is about
  // timing, so the bits are reported and not checked.
  tc_drain(1000);
  u_tc.compare_all();
  check(u_tc.stream_errors == 0, "every beat is a serial bit, in order");
  check(u_tc.timing_errors == 0, "tc_bit stable around every tc_clk edge");
  $display("%0d serial bit errors in %0d bits", u_tc.serial_errors, u_tc.serial_checked);
endtask

// carrier loop and the acquisition group committed together
task automatic tc_acq_up(input cpll_setup_t carrier);
  longint unsigned clocks;
  ddc_enable();
  cpll_write(carrier);
  tc_acq_group_write(4, 1'b1);
  u_tc.set_bit_period(u_ref.tc_bit_clocks(32.0e3));
  u_tc.content_check = 1'b1;
  commit((1 << RBX_GRP_DDC) | (1 << RBX_GRP_CPLL) | (1 << RBX_GRP_TCD), 2000);
  tc_serial_base = u_tc.serial_bits.size();
  wait_lock(TC_CARRIER_LOCK_MAX, clocks);
  $display("carrier lock after %0d clocks", clocks);
  tc_wait_bit_lock(400_000, clocks);
  $display("bit lock %0d clocks after carrier lock", clocks);
endtask

task automatic test_tc_serial_presetn();
  real amp;
  cpll_setup_t carrier;
  longint unsigned released;
  int cuts;
  int rises;
  int cut_errors;
  set_watchdog(2_000_000);
  start_up();
  tc_uplink(30.0e3, 0.0, TC_STREAM_CN0, 64.0e3, 32.0e3, 0, amp);
  carrier = tc_cpll_setup(30.0e3 + 100.0, amp);
  tc_acq_up(carrier);
  tc_wait_bits(40, 200_000);

  // presetn for 4 clocks early in a high phase of a one
  do @(posedge tc_clk); while (tc_bit !== 1'b1);
  wait_clocks(100 + $urandom_range(0, 200));
  cuts = u_dut.u_tc_serial_chk.cuts;
  rises = u_dut.u_tc_serial_chk.rises;
  @(posedge clk);
  #(CLK_PERIOD_NS / 3.0);
  presetn = 1'b0;
  u_ref.reset_registers();
  wait_clocks(4);
  #(CLK_PERIOD_NS / 3.0);
  presetn = 1'b1;
  released = cycle;
  while (tc_clk === 1'b1 && cycle - released < 20) @(posedge clk);
  $display("tc_clk fell %0d clocks after presetn rose, tc_bit %b", cycle - released, tc_bit);
  wait_clocks(2);
  check(tc_clk === 1'b0 && tc_bit === 1'b0 && tc_lock === 1'b0,
        "tc_clk, tc_bit and tc_lock low after the reload");
  check(u_dut.u_tc_serial_chk.cuts == cuts + 1, "the serial checker saw one cut high phase");
  wait_clocks(4 * longint'(u_ref.tc_bit_clocks(32.0e3)));
  check(u_dut.u_tc_serial_chk.rises == rises, "no rise of tc_clk after the reload");

  // The decoder model counts the cut bit as a timing error, as it does for a commit that clears EN.
  cut_errors = u_tc.timing_errors;
  $display("decoder timing errors at the cut: %0d", cut_errors);
  tc_drain(1000);
  u_tc.mark(1'b1);

  // the same settings again, and the serial output back on the symbol clock
  tc_acq_up(carrier);
  tc_wait_bits(100, 300_000);
  tc_drain(1000);
  u_tc.compare_all();
  check(u_tc.stream_errors == 0 && u_tc.stream_drops == 0, "every beat is a serial bit, in order");
  check(u_tc.serial_errors == 0, $sformatf("%0d serial bit errors", u_tc.serial_errors));
  check(u_tc.align_failures == 0, "every lock's bits match the sent bits");
  check(u_tc.timing_errors == cut_errors, $sformatf(
        "%0d decoder timing errors after the cut", u_tc.timing_errors - cut_errors));
endtask
