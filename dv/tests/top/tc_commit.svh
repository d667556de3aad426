// tc_commit_running, tc_commit_idle: commits while bits flow, and commits that meet an idle or
// out-of-range demodulator
// tc_commit_running 1.7e6 clocks, tc_commit_idle 1.2e6.

// The pending bit must clear at the next symbol boundary. One symbol plus the 1 Msps sample
// grid and the status poll is the most that takes.
task automatic tc_commit_timed(output longint unsigned clocks);
  logic [31:0] pending;
  longint unsigned start;
  reg_write(RBX_SYS_COMMIT, 32'd1 << RBX_GRP_TCD);
  start = cycle;
  forever begin
    reg_read(RBX_SYS_COMMIT, pending);
    if (!pending[RBX_GRP_TCD]) break;
    if (cycle - start > 200_000) fail("TCD commit still pending after 200000 clocks");
  end
  clocks = cycle - start;
  u_ref.commits_taken(1 << RBX_GRP_TCD);
endtask

task automatic test_tc_commit_running();
  tcd_setup_t tc;
  longint unsigned clocks;
  real bit_clocks;
  logic [31:0] flags;
  logic [31:0] word;
  set_watchdog(3_000_000);
  start_up();
  tc = tcd_default(TC_STREAM_SC_HZ, TC_STREAM_RATE);
  tc_stream_up(tc);
  bit_clocks = u_ref.tc_bit_clocks(TC_STREAM_RATE);
  tc_wait_bits(200, 600_000);
  clear_flags();
  tc_lock_watch = 1'b1;

  // narrower loops, committed three times at random points of the symbol
  for (int k = 0; k < 3; k++) begin
    wait_clocks($urandom_range(0, $rtoi(bit_clocks)));
    tc.costas_bl_hz = tc.costas_bl_hz * 0.5;
    tc.dttl_bl_hz = tc.dttl_bl_hz * 0.5;
    tcd_write(tc, 1'b1);
    tc_commit_timed(clocks);
    $display("commit %0d taken within %0d clocks", k, clocks);
    check(clocks <= longint'(bit_clocks) + 80, $sformatf(
          "commit taken within one symbol (%0d clocks, symbol %.0f)", clocks, bit_clocks));
    tc_wait_bits(150, 400_000);
  end
  tc_lock_watch = 1'b0;
  check(tc_lock_drops == 0, "bit lock held through the commits");
  read_flags(flags);
  check(!flags[RBX_FLAG_TCD_LOSS], "no loss of bit lock");
  stat_read(RBX_BLK_TCD, RBX_TCD_S_EVENTS, word);
  check(word[15:8] == 8'd0 && word[23:16] == 8'd0, $sformatf(
        "no lock loss or saturation event (EVENTS 0x%08h)", word));
  tc_check_bits_word(bit_clocks);
  tc_drain(1000);
  tc_stream_checks(0);
endtask

// A commit is taken in the clock after the request while the symbol-rate word is zero or the
// settings are out of range, so COMMIT reads 0 on the first read after the write.
task automatic tc_commit_next_clock(input string what);
  logic [31:0] pending;
  reg_write(RBX_SYS_COMMIT, 32'd1 << RBX_GRP_TCD);
  reg_read(RBX_SYS_COMMIT, pending);
  check(!pending[RBX_GRP_TCD], $sformatf("%s: commit taken at once", what));
  u_ref.commits_taken(1 << RBX_GRP_TCD);
  while (pending[RBX_GRP_TCD]) reg_read(RBX_SYS_COMMIT, pending);
endtask

task automatic tc_check_range(input bit expect_range, input string what);
  logic [31:0] state;
  wait_clocks(4);
  stat_read(RBX_BLK_TCD, RBX_TCD_S_STATE, state);
  check(state[RBX_TCD_STATE_RANGE] == expect_range, $sformatf(
        "%s: STATE.RANGE %0d (STATE 0x%08h)", what, state[RBX_TCD_STATE_RANGE], state));
  if (expect_range)
    check(!state[RBX_TCD_STATE_BIT_LOCK] && tc_lock === 1'b0, $sformatf("%s: no bit lock", what));
endtask

task automatic test_tc_commit_idle();
  tcd_setup_t tc;
  tcd_setup_t bad;
  logic [31:0] word;
  longint unsigned clocks;
  int serial_before;
  set_watchdog(4_000_000);
  start_up();
  tc = tcd_default(TC_STREAM_SC_HZ, TC_STREAM_RATE);
  tc_stream_up(tc);
  tc_wait_bits(100, 400_000);

  // symbol-rate word zero while running, with TREADY low so that bits are queued
  u_tc.set_ready_percent(0);
  wait_clocks(3 * longint'(u_ref.tc_bit_clocks(TC_STREAM_RATE)));
  cfg_write(RBX_BLK_TCD, RBX_TCD_W_SYM_FREQ_LO, 32'd0);
  cfg_write(RBX_BLK_TCD, RBX_TCD_W_SYM_FREQ_HI, 32'd0);

  // the active settings still run, so this one waits for the symbol boundary
  tc_commit_timed(clocks);
  check(clocks <= longint'(u_ref.tc_bit_clocks(TC_STREAM_RATE)) + 80, $sformatf(
        "zero symbol-rate word taken at the next symbol boundary (%0d clocks)", clocks));
  tc_check_range(1'b1, "symbol-rate word zero");
  serial_before = u_tc.serial_bits.size();
  wait_clocks(4 * longint'(u_ref.tc_bit_clocks(TC_STREAM_RATE)));
  check(u_tc.serial_bits.size() <= serial_before + 1, "no new serial bits while out of range");
  check(tc_tvalid === 1'b1, "queued bits still offered while out of range");

  // Design review row 5: a second commit meets the idle demodulator, whose boundary never comes
  cfg_write(RBX_BLK_TCD, RBX_TCD_W_LOCK_THR, 32'h0004_4000 | (32'(tc.ebn0_win) << 20));
  tc_commit_next_clock("second commit at symbol-rate word zero");

  // going idle may drop the serial edge of the last bit, as clearing EN does
  tc_drain(1000);
  u_tc.mark(1'b1);

  // each out-of-range case, committed at once from the idle state
  bad = tc;
  bad.sc_hz = 48.0e3;
  tcd_write(bad, 1'b1);
  tc_commit_next_clock("subcarrier below twice the bit rate");
  tc_check_range(1'b1, "subcarrier 48 kHz at 32 kbit/s");
  bad = tc;
  bad.bit_rate = 33.0e3;
  bad.sc_hz = 66.0e3;
  tcd_write(bad, 1'b1);
  tc_commit_next_clock("bit rate above 32 kbit/s");
  tc_check_range(1'b1, "33 kbit/s on 66 kHz");
  bad = tc;
  bad.bit_rate = 3.9;
  bad.sc_hz = 2.0e3;
  tcd_write(bad, 1'b1);
  tc_commit_next_clock("bit rate below 4 bit/s");
  tc_check_range(1'b1, "3.9 bit/s on 2 kHz");
  bad = tc;
  bad.sc_hz = 1.9e3;
  bad.bit_rate = 500.0;
  tcd_write(bad, 1'b1);
  tc_commit_next_clock("subcarrier below 2 kHz");
  tc_check_range(1'b1, "500 bit/s on 1.9 kHz");
  bad = tc;
  bad.sc_hz = 65.0e3;
  tcd_write(bad, 1'b1);
  tc_commit_next_clock("subcarrier above 64 kHz");
  tc_check_range(1'b1, "32 kbit/s on 65 kHz");

  // in range again: at the limits, 32 kbit/s on exactly 64 kHz, committed at once from idle
  u_tc.set_ready_percent(70);
  tcd_write(tc, 1'b1);
  tc_commit_next_clock("back in range from idle");
  tc_check_range(1'b0, "32 kbit/s on 64 kHz");
  tc_wait_bit_lock(1_000_000, clocks);
  $display("bit lock again %0d clocks after the settings came back", clocks);
  tc_wait_bits(200, 600_000);
  stat_read(RBX_BLK_TCD, RBX_TCD_S_EVENTS, word);
  check(word[23:16] == 8'd0, "no saturation event");
  tc_drain(1000);
  tc_stream_checks(-1);
endtask
