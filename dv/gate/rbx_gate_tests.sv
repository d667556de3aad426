// Short top-level tests for a netlist, bound into tb_top
//
// gate_lock (transponder builds): carrier lock at rest and the coherent downlink at M/N = 880/749.
// gate_tc (command receiver): carrier and bit lock at 32 kbit/s on 64 kHz, and 64 bits out on both
// telecommand interfaces, checked against the sent bits.
// Both start from X and pass through the testbench's own tasks and verdict.
module rbx_gate_tests;

  `include "rbx_regmap.vh"

  localparam int GATE_M = 880;
  localparam int GATE_N = 749;
  localparam real GATE_PP_MAX = 0.01;

  longint unsigned gate_settle = 64_000;
  longint unsigned gate_span = 64_000;

  task automatic outputs_known(input string when);
    logic [15:0] controls;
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
    tb_top.check(!$isunknown(controls), {"control outputs known ", when});
  endtask

  task automatic netlist_verdict();
    tb_top.check(tb_top.u_dut.u_known_chk.check_count > 0, "control outputs checked");
    tb_top.check(tb_top.u_dut.mismatch_count == 0, $sformatf(
                 "netlist outputs equal the RTL's over %0d clocks", tb_top.u_dut.compare_count));
  endtask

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
  end

endmodule

bind tb_top rbx_gate_tests u_gate_tests ();
