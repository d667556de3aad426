// Short top-level tests for a netlist, bound into tb_top
//
// gate_lock (transponder builds): carrier lock at rest and the coherent downlink at M/N = 880/749.
// gate_tc (command receiver): carrier and bit lock at 32 kbit/s on 64 kHz, and 64 bits out on both
// telecommand interfaces, checked against the sent bits.
// Both start from X and pass through the testbench's own tasks and verdict.
module rbx_gate_tests;

  `include "rbx_regmap.vh"
  `include "rbx_cpll_regs.vh"
  `include "rbx_ref_regs.vh"

  localparam int GATE_M = 880;
  localparam int GATE_N = 749;
  localparam real GATE_PP_MAX = 0.01;

  longint unsigned gate_settle = 64_000;
  longint unsigned gate_span = 64_000;

  task automatic outputs_known(input string when);
    logic [15:0] controls;
    logic [11:0] channel1;
    controls = {
      tb_top.pready,
      tb_top.pslverr,
      tb_top.irq,
      tb_top.tc_tvalid,
      tb_top.tc_bit,
      tb_top.tc_clk,
      tb_top.tc_lock,
      tb_top.tm_clk,
      tb_top.agc_gain
    };
    channel1 = {tb_top.tc1_tvalid, tb_top.tc1_bit, tb_top.tc1_clk, tb_top.tc1_lock, tb_top.agc1_gain};
    tb_top.check(!$isunknown(controls), {"control outputs known ", when});
    if (tb_top.CHANNELS == 2)
      tb_top.check(!$isunknown(channel1), {"channel 1 control outputs known ", when});
  endtask

  // The RTL lists run these tests on rbx_top itself, which has no netlist to compare.
  task automatic netlist_verdict();
`ifdef RBX_GATE_RTL
    $display("RTL run: no netlist compared");
`else
    $display("control outputs checked in %0d clocks, unknown in %0d",
             tb_top.u_dut.u_known_chk.check_count, tb_top.u_dut.u_known_chk.fail_count);
    tb_top.check(tb_top.u_dut.u_known_chk.check_count > 0, "control outputs checked");
    tb_top.check(tb_top.u_dut.u_known_chk.fail_count == 0, "control outputs never unknown");
    tb_top.check(tb_top.u_dut.mismatch_count == 0, $sformatf(
                 "netlist outputs equal the RTL's over %0d clocks", tb_top.u_dut.compare_count));
`endif
  endtask

`ifdef RBX_DUAL_TESTS
  // carrier lock of both channels from their STATE words, in clocks from the call
  task automatic wait_both_locks(input longint unsigned max_clocks,
                                 output longint unsigned lock_clocks[2]);
    longint unsigned start;
    bit locked;
    start = tb_top.cycle;
    lock_clocks = '{0, 0};
    while (lock_clocks[0] == 0 || lock_clocks[1] == 0) begin
      for (int channel = 0; channel < 2; channel++) begin
        if (lock_clocks[channel] == 0) begin
          tb_top.rx_carrier_locked(channel, locked);
          if (locked) lock_clocks[channel] = tb_top.cycle - start;
        end
      end
      if (tb_top.cycle - start > max_clocks)
        tb_top.fail($sformatf("carrier lock of channel 0 after %0d, channel 1 after %0d clocks",
                              lock_clocks[0], lock_clocks[1]));
      tb_top.wait_clocks(256);
    end
    $display("carrier lock after %0d clocks on channel 0 and %0d on channel 1", lock_clocks[0],
             lock_clocks[1]);
  endtask

  task automatic lock_flags(input int flag, input string what);
    logic [31:0] flags;
    for (int channel = 0; channel < 2; channel++) begin
      tb_top.rx_read_flags(channel, flags);
      tb_top.check(flags[flag], $sformatf("channel %0d %s flag set (FLAGS 0x%08h)", channel, what,
                                          flags));
    end
  endtask
`endif

  task automatic test_gate_lock();
    longint unsigned clocks;
    logic [31:0] flags;
    real pp;
    tb_top.set_watchdog(1_500_000);
    tb_top.start_up();
    outputs_known("after reset");
    tb_top.uplink_carrier(0.5, 0.0, 0.0, 999.0);
    tb_top.ddc_enable();
    tb_top.cpll_write(tb_top.cpll_default(100.0));
    tb_top.xnco_write(1'b1, 1'b1, GATE_M, GATE_N, 0.0);
    tb_top.dlmod_write(1'b1, 0.9, 0.0, 1'b0, 0.0, 0.0, 0.0);
    tb_top.commit(
        (1 << RBX_GRP_DDC) | (1 << RBX_GRP_CPLL) | (1 << RBX_GRP_XNCO) | (1 << RBX_GRP_DLMOD),
        2000);
    tb_top.wait_lock(900_000, clocks);
    $display("carrier lock after %0d clocks", clocks);
    tb_top.read_flags(flags);
    tb_top.check(flags[RBX_FLAG_CPLL_LOCK], "lock flag set");

    void'($value$plusargs("GATE_SETTLE=%d", gate_settle));
    tb_top.wait_clocks(gate_settle);
    tb_top.check(tb_top.u_dut.xnco_exact === 1'b1, "xnco_exact high in lock");
    tb_top.check(tb_top.u_dut.xnco_m == 12'(GATE_M) && tb_top.u_dut.xnco_n == 12'(GATE_N),
                 "active M and N");
    tb_top.coherence_start(GATE_M, GATE_N);
    tb_top.wait_clocks(gate_span);
    tb_top.coherence_stop();
    pp = tb_top.coherence.high - tb_top.coherence.low;
    $display("downlink - M/N x uplink: peak-to-peak %.5f cycle over %0d clocks (limit %.3f)", pp,
             tb_top.coherence.n, GATE_PP_MAX);
    tb_top.check(pp < GATE_PP_MAX, $sformatf("coherent phase peak-to-peak %.5f cycle", pp));
    tb_top.check(tb_top.u_dac.amplitude > 1000.0, $sformatf(
                 "downlink amplitude %.0f LSB", tb_top.u_dac.amplitude));
    tb_top.check(tb_top.carrier_locked(), "lock held");
    tb_top.check(tb_top.u_dut.u_turnaround_chk.check_count > gate_span,
                 "turnaround relation checked");
    netlist_verdict();
  endtask

`ifdef RBX_TC_TESTS
  task automatic test_gate_tc();
    real amp;
    longint unsigned clocks;
    tb_top.set_watchdog(2_000_000);
    tb_top.start_up();
    outputs_known("after reset");
    tb_top.tc_uplink(0.0, 0.0, 75.0, 64.0e3, 32.0e3, 0, amp);
    tb_top.tc_receiver_up(tb_top.tc_cpll_setup(100.0, amp), tb_top.tcd_default(64.0e3, 32.0e3));
    tb_top.wait_lock(tb_top.TC_CARRIER_LOCK_MAX, clocks);
    $display("carrier lock after %0d clocks", clocks);
    tb_top.tc_wait_bit_lock(1_000_000, clocks);
    $display("bit lock %0d clocks after carrier lock", clocks);
    tb_top.tc_wait_bits(64, 200_000);
    tb_top.tc_stream_checks(-1);
    netlist_verdict();
  endtask
`endif

`ifdef RBX_SWITCH_TESTS
  localparam real GATE_DUAL_AMP = 0.5;
  localparam longint unsigned GATE_LOCK_MAX = 900_000;
  localparam longint unsigned GATE_LOSS_MAX = 400_000;

  // One failed lock window drops the lock, so that the blocked channel goes within two windows.
  localparam logic [31:0] GATE_LOCK_COUNT = (32'd2 << RBX_CPLL_LOCK_CNT_LSB) |
      (32'd1 << RBX_CPLL_LOSS_CNT_LSB);

  task automatic gate_carrier_up(input int channel);
    tb_top.rx_page = channel[0];
    tb_top.ddc_enable();
    tb_top.cpll_write(tb_top.cpll_default(tb_top.DUAL_OFFSET_HZ + 100.0));
    tb_top.cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_LOCK_COUNT, GATE_LOCK_COUNT);
    if (channel == 0) begin
      tb_top.xnco_write(1'b1, 1'b1, GATE_M, GATE_N, 0.0);
      tb_top.dlmod_write(1'b1, 0.9, 0.0, 1'b0, 0.0, 0.0, 0.0);
      tb_top.commit(
          (1 << RBX_GRP_DDC) | (1 << RBX_GRP_CPLL) | (1 << RBX_GRP_XNCO) | (1 << RBX_GRP_DLMOD),
          2000);
    end else begin
      tb_top.commit((1 << RBX_GRP_DDC) | (1 << RBX_GRP_CPLL), 2000);
    end
    tb_top.rx_page = 1'b0;
  endtask

  task automatic test_gate_dual_switch();
    longint unsigned lock_clocks[2];
    longint unsigned blocked;
    logic [31:0] state;
    logic [31:0] changes;
    logic [31:0] flags;
    real baseline;
    real pp;
    tb_top.set_watchdog(1_200_000);
    tb_top.start_up();
    outputs_known("after reset");
    tb_top.check(tb_top.CHANNELS == 2, "built with two channels");

    // both antennas on one clean uplink, channel 0 with the coherent downlink
    tb_top.uplink_carrier(GATE_DUAL_AMP, tb_top.DUAL_OFFSET_HZ, 0.0, 999.0);
    tb_top.dual_paths();
    gate_carrier_up(0);
    gate_carrier_up(1);
    wait_both_locks(GATE_LOCK_MAX, lock_clocks);
    lock_flags(RBX_FLAG_CPLL_LOCK, "carrier lock");

    // The policy is committed once both are in lock, because a channel that locks alone would
    // take the reference.
    tb_top.switch_policy_commit(RBX_REF_MODE_AUTO, 1'b0);
    tb_top.switch_ref_check(1'b0, 0, "automatic policy with both channels in lock");
    tb_top.check(tb_top.u_dut.xnco_exact === 1'b1, "xnco_exact high before the switch");
    tb_top.clear_flags();
    tb_top.switch_watch_start($itor(GATE_M) / $itor(GATE_N));
    tb_top.wait_clocks(32_768);
    baseline = tb_top.switch_step_max;

    // channel 0 blocked
    tb_top.u_gen.set_antenna(0, 1'b0);
    blocked = tb_top.cycle;
    tb_top.switch_wait(1, GATE_LOSS_MAX, "antenna 0 blocked");
    $display("reference switch %0d clocks after the block", tb_top.switch_clock[0] - blocked);
    tb_top.check(tb_top.switch_to[0] == 1'b1, "the reference moves to channel 1");
    tb_top.switch_check_continuity(0, baseline, "antenna 0 blocked");
    tb_top.switch_check_exact(0, 48, tb_top.SWITCH_EXACT_MAX_CLOCKS, "antenna 0 blocked");
    tb_top.switch_watch = 1'b0;
    pp = tb_top.switch_downlink_residual.high - tb_top.switch_downlink_residual.low;
    $display("downlink - M/N x reference: peak-to-peak %.5f cycle over %0d clocks (limit %.3f)", pp,
             tb_top.switch_downlink_residual.n, GATE_PP_MAX);
    tb_top.check(pp < GATE_PP_MAX, $sformatf("downlink phase continuous, %.5f cycle", pp));

    tb_top.switch_ref_read(state, changes);
    tb_top.check(state[RBX_REF_STATE_ACTIVE] && !state[RBX_REF_STATE_LOCK0] &&
                     state[RBX_REF_STATE_LOCK1] && changes == 32'd1,
                 $sformatf("reference STATE 0x%08h CHANGES %0d after the switch", state, changes));
    tb_top.read_flags(flags);
    tb_top.check(flags[RBX_FLAG_REF_CHANGE], "FLAGS.REF_CHANGE set by the switch");
    tb_top.check(tb_top.u_dut.xnco_exact === 1'b1 && tb_top.u_dut.xnco_m == 12'(GATE_M) &&
                     tb_top.u_dut.xnco_n == 12'(GATE_N), "exact turnaround at M/N 880/749");
    netlist_verdict();
  endtask
`endif

`ifdef RBX_DUAL_TESTS
  task automatic test_gate_dual_tc();
    real amp;
    longint unsigned lock_clocks[2];
    longint unsigned clocks;
    int base0;
    int base1;
    tb_top.set_watchdog(1_500_000);
    tb_top.start_up();
    outputs_known("after reset");
    tb_top.check(tb_top.CHANNELS == 2, "built with two channels");

    // the settings of dual_lock_cmd on both channels
    amp = tb_top.uplink_amp_for_cn0(tb_top.DUAL_CN0, tb_top.TC_NOISE_RMS);
    if (amp > 0.3) amp = 0.3;
    tb_top.dual_uplink(amp, tb_top.DUAL_CN0);
    for (int channel = 0; channel < 2; channel++)
      tb_top.dual_tc_up(channel, tb_top.tc_cpll_setup(tb_top.DUAL_OFFSET_HZ + 100.0, amp),
                        tb_top.tcd_default(tb_top.DUAL_SC_HZ, tb_top.DUAL_BIT_RATE));
    base0 = tb_top.u_tc.serial_bits.size();
    base1 = tb_top.u_tc1.serial_bits.size();

    wait_both_locks(tb_top.TC_CARRIER_LOCK_MAX, lock_clocks);
    lock_flags(RBX_FLAG_CPLL_LOCK, "carrier lock");
    tb_top.dual_wait_bit_lock(1_000_000, clocks);
    $display("bit lock on both channels %0d clocks after both carrier locks", clocks);
    lock_flags(RBX_FLAG_TCD_LOCK, "bit lock");

    tb_top.dual_lock_watch = 1'b1;
    tb_top.dual_wait_bits(64, 300_000);
    tb_top.dual_lock_watch = 1'b0;
    tb_top.check(tb_top.dual_lock_drops[0] == 0 && tb_top.dual_lock_drops[1] == 0, $sformatf(
                 "bit lock held (%0d and %0d clocks low)", tb_top.dual_lock_drops[0],
                 tb_top.dual_lock_drops[1]));
    tb_top.dual_check_bits_word(0, base0);
    tb_top.dual_check_bits_word(1, base1);
    tb_top.dual_drain(1000);
    tb_top.dual_stream_checks(1);
    netlist_verdict();
  endtask
`endif

  // The test is claimed in the first time step, as the processes of tb_top do.
  initial begin
    wait (tb_top.test_selected);
    if (tb_top.test_name == "gate_lock") begin
      tb_top.test_claimed = 1'b1;
      test_gate_lock();
      tb_top.finish_test();
    end
`ifdef RBX_TC_TESTS
    if (tb_top.test_name == "gate_tc") begin
      tb_top.test_claimed = 1'b1;
      test_gate_tc();
      tb_top.finish_test();
    end
`endif
`ifdef RBX_SWITCH_TESTS
    if (tb_top.test_name == "gate_dual_switch") begin
      tb_top.test_claimed = 1'b1;
      test_gate_dual_switch();
      tb_top.finish_test();
    end
`endif
`ifdef RBX_DUAL_TESTS
    if (tb_top.test_name == "gate_dual_tc") begin
      tb_top.test_claimed = 1'b1;
      test_gate_dual_tc();
      tb_top.finish_test();
    end
`endif
  end

endmodule

bind tb_top rbx_gate_tests u_gate_tests ();
