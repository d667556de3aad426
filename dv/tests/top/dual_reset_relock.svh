// dual_reset_relock: both channels relock from their committed groups after rst_n alone and after
// a release of one channel's CHAN_RESET bit, with no commit after either (about 2.7e6 clocks)

// Bit lock after the core reset took up to 1.34 M clocks in our runs, the DTTL pulling in slowly.
localparam longint unsigned RELOCK_BIT_LOCK_MAX = 2_500_000;
localparam int RELOCK_BITS = 100;
localparam int RELOCK_HOLD_CLOCKS = 3000;

// every configuration word of the receiver blocks against the register model's committed copy
task automatic relock_regs_check(input string what);
  logic [3:0] blocks[3] = '{RBX_BLK_DDC, RBX_BLK_CPLL, RBX_BLK_TCD};
  logic [31:0] data;
  logic [31:0] expected;
  int wrong;
  for (int channel = 0; channel < 2; channel++) begin
    wrong = 0;
    rx_page = channel[0];
    foreach (blocks[k]) begin
      for (int w = 0; w < u_ref.block_ncfg(blocks[k]); w++) begin
        stat_read_cfg(blocks[k], w, data);
        expected = channel ? u_ref.committed1[blocks[k]][w] : u_ref.committed[blocks[k]][w];
        if (data != expected) begin
          if (wrong == 0)
            $display("%s: channel %0d block %0h word %0d reads 0x%08h, committed 0x%08h", what,
                     channel, blocks[k], w, data, expected);
          wrong++;
        end
      end
    end
    reg_read(rx_addr(RBX_SYS_COMMIT), data);
    rx_page = 1'b0;
    check(wrong == 0, $sformatf("%s: channel %0d configuration reads the committed values (%0d differ)",
                                what, channel, wrong));
    check(data[RBX_GRP_N-1:0] == '0, $sformatf("%s: channel %0d COMMIT 0x%08h", what, channel,
                                                data));
  end
endtask

task automatic stat_read_cfg(input logic [3:0] block, input int word, output logic [31:0] data);
  reg_read(rx_addr(u_ref.cfg_addr(block, word)), data);
endtask

// Stream and serial bits of one sink since the start. Polarity may change at every new lock, so
// only the lock count is checked with it.
`define RELOCK_SINK_CHECKS(SINK, CHANNEL, LOCKS) \
  begin \
    logic [31:0] drops; \
    dual_serial_edge(CHANNEL); \
    SINK.compare_all(); \
    $display("channel %0d: %0d beats, %0d serial bits, %0d checked, %0d dropped, %0d flushed, %0d errors", \
             CHANNEL, SINK.beat_bits.size(), SINK.serial_bits.size(), SINK.serial_checked, \
             SINK.stream_drops, SINK.stream_flushed, SINK.stream_errors); \
    SINK.report(); \
    check(SINK.stream_errors == 0, $sformatf("channel %0d: every beat is a serial bit", CHANNEL)); \
    check(SINK.stream_drops == 0 && SINK.stream_gaps == 0, \
          $sformatf("channel %0d: no bit missing from the stream", CHANNEL)); \
    rx_stat_read(CHANNEL, RBX_BLK_TCD, RBX_TCD_S_DROPS, drops); \
    check(drops[15:0] == 16'd0, $sformatf("channel %0d: DROPS %0d", CHANNEL, drops[15:0])); \
    check(SINK.serial_errors == 0 && SINK.align_failures == 0, \
          $sformatf("channel %0d: serial bits match the sent bits", CHANNEL)); \
    check(SINK.timing_errors == 0, $sformatf("channel %0d: tc_bit stable at tc_clk", CHANNEL)); \
    check(SINK.range_errors == 0, $sformatf("channel %0d: soft bits in range", CHANNEL)); \
    check(SINK.lock_count == LOCKS, $sformatf("channel %0d: %0d locks, %0d expected", CHANNEL, \
                                              SINK.lock_count, LOCKS)); \
  end

// serial edges of one channel seen by the bound checker
function automatic int relock_serial_rises(input int channel);
`ifdef RBX_TC_SERIAL_CHK
  return channel ? int'(u_dut.u_tc1_serial_chk.rises) : int'(u_dut.u_tc_serial_chk.rises);
`else
  return -1;
`endif
endfunction

task automatic test_dual_reset_relock();
  real amp;
  cpll_setup_t carrier;
  tcd_setup_t tc;
  longint unsigned clocks;
  logic [31:0] data;
  logic [31:0] expected;
  bit err;
  int rises[2];
  int checked_other;
  set_watchdog(9_000_000);
  start_up();
  check(CHANNELS == 2, "built with two channels");
  check(relock_serial_rises(0) >= 0, "serial output checker bound");

  amp = uplink_amp_for_cn0(DUAL_CN0, TC_NOISE_RMS);
  if (amp > 0.3) amp = 0.3;
  dual_uplink(amp, DUAL_CN0);
  carrier = tc_cpll_setup(DUAL_OFFSET_HZ + 100.0, amp);
  tc = tcd_default(DUAL_SC_HZ, DUAL_BIT_RATE);
  dual_tc_up(0, carrier, tc);
  dual_tc_up(1, carrier, tc);
  dual_wait_bit_lock(RELOCK_BIT_LOCK_MAX, clocks);
  $display("bit lock on both channels after %0d clocks", clocks);
  dual_wait_bits(RELOCK_BITS, 1_000_000);
  relock_regs_check("before the core reset");

  // rst_n alone with bits flowing under random backpressure, and an access in the first clock
  // after the pin rises
  @(posedge clk);
  #(CLK_PERIOD_NS / 3.0);
  rst_n = 1'b0;
  u_ref.reset_core();
  wait_clocks(6);
  check(tc_tvalid === 1'b0 && tc_clk === 1'b0 && tc_lock === 1'b0 && tc1_tvalid === 1'b0 &&
            tc1_clk === 1'b0 && tc1_lock === 1'b0, "telecommand outputs low in core reset");
  @(posedge clk);
  #(CLK_PERIOD_NS / 3.0);
  rst_n = 1'b1;
  u_apb.read(RBX_CH1_OFFSET | u_ref.cfg_addr(RBX_BLK_TCD, RBX_TCD_W_SYM_FREQ_LO), data, err);
  expected = u_ref.committed1[RBX_BLK_TCD][RBX_TCD_W_SYM_FREQ_LO];
  check(!err && data == expected && u_apb.last_wait_states == 0, $sformatf(
        "first access after rst_n: channel 1 SYM_FREQ_LO 0x%08h (0x%08h expected), PSLVERR %0d, %0d wait states",
        data, expected, err, u_apb.last_wait_states));
  u_tc.mark(1'b0);
  u_tc1.mark(1'b0);
  relock_regs_check("after the core reset");

  // no commit from here on: both channels must lock from the committed groups
  for (int channel = 0; channel < 2; channel++) begin
    ref_state_t state;
    ref_wait_lock(channel, 1'b1, RELOCK_BIT_LOCK_MAX, clocks, state);
    $display("channel %0d: carrier lock %0d clocks later", channel, clocks);
  end
  dual_wait_bit_lock(RELOCK_BIT_LOCK_MAX, clocks);
  $display("bit lock on both channels %0d clocks after the core reset", clocks);
  dual_wait_bits(RELOCK_BITS, 1_000_000);

  // channel 1 held for a while and released, channel 0 watched throughout
  tc_lock_watch = 1'b1;
  rises[0] = relock_serial_rises(0);
  checked_other = u_tc.serial_checked;
  reg_write(RBX_SYS_CHAN_RESET, 32'd2);
  wait_clocks(RELOCK_HOLD_CLOCKS);
  check(tc1_lock === 1'b0 && tc1_tvalid === 1'b0 && tc1_clk === 1'b0,
        "channel 1 outputs low in its hold");
  u_tc1.mark(1'b0);
  reg_write(RBX_SYS_CHAN_RESET, 32'd0);
  relock_regs_check("after channel 1's release");
  begin
    longint unsigned start;
    start = cycle;
    while (tc1_lock !== 1'b1) begin
      wait_clocks(16);
      if (cycle - start > RELOCK_BIT_LOCK_MAX)
        fail($sformatf("channel 1: no bit lock within %0d clocks of its release",
                       RELOCK_BIT_LOCK_MAX));
    end
    $display("channel 1: bit lock %0d clocks after its release", cycle - start);
  end
  dual_wait_bits(RELOCK_BITS, 1_000_000);
  tc_lock_watch = 1'b0;
  check(tc_lock_drops == 0, $sformatf("channel 0 kept bit lock through channel 1's hold (%0d clocks low)",
                                      tc_lock_drops));
  $display("channel 0: %0d serial edges and %0d checked bits across channel 1's hold and relock",
           relock_serial_rises(0) - rises[0], u_tc.serial_checked - checked_other);
  check(u_tc.serial_checked - checked_other >= RELOCK_BITS, "channel 0 delivered through the hold");

  dual_drain(1000);
  `RELOCK_SINK_CHECKS(u_tc, 0, 2)
  `RELOCK_SINK_CHECKS(u_tc1, 1, 3)
  rises[0] = relock_serial_rises(0);
  rises[1] = relock_serial_rises(1);
  $display("serial checker: %0d and %0d rising edges", rises[0], rises[1]);
  check(rises[0] == u_tc.serial_bits.size() && rises[1] == u_tc1.serial_bits.size(), $sformatf(
        "serial checker saw every bit (%0d and %0d, the decoders %0d and %0d)", rises[0], rises[1],
        u_tc.serial_bits.size(), u_tc1.serial_bits.size()));
endtask
