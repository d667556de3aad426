// tc_late_start: a command that starts on a carrier that the demodulator has already been running
// on, six times
// 2.4e6 clocks.

// pass geometry: carrier 10 kHz above fs/4 at 2500 LSB with 40 LSB rms of white noise
localparam real TC_PASS_OFFSET_HZ = 10.0e3;
localparam real TC_PASS_AMP_LSB = 2500.0;
localparam real TC_PASS_NOISE_LSB = 40.0;

// Bit lock within a few thousand symbols of the command, and the symbol clock near the rate.
localparam int TC_LATE_LOCK_SYMBOLS = 2000;
localparam real TC_LATE_WORD_SPAN = 0.5;

// the pass geometry's carrier, with the carrier loop locked on it
task automatic tc_pass_carrier();
  real cn0;
  longint unsigned clocks;
  tc_bare_carrier(TC_PASS_OFFSET_HZ, TC_PASS_AMP_LSB, TC_PASS_NOISE_LSB, 640000, cn0);
  wait_lock(TC_CARRIER_LOCK_MAX, clocks);
  $display("carrier lock after %0d clocks, C/N0 %.1f dBHz", clocks, cn0);
endtask

task automatic tc_sym_word_read(output longint word);
  logic [31:0] lo;
  logic [31:0] hi;
  stat_read(RBX_BLK_TCD, RBX_TCD_S_SYM_FREQ_LO, lo);
  stat_read(RBX_BLK_TCD, RBX_TCD_S_SYM_FREQ_HI, hi);
  word = longint'({hi[7:0], lo});
endtask

// EN set or cleared by a commit. EN is cleared just after a fall of tc_clk, so that no high
// phase is cut.
task automatic tc_acq_enable(input bit enable);
  if (!enable && tc_lock === 1'b1) @(negedge tc_clk);
  tc_acq_ctrl_write(enable);
  commit(1 << RBX_GRP_TCD, 2000);
  if (!enable) u_tc.mark(1'b1);
endtask

task automatic tc_command(input bit on);
  if (on) u_gen.set_tc(TC_INDEX_RAD, 64.0e3, 32.0e3, 0);
  else u_gen.set_tc(0.0, 0.0, 0.0, 0);
endtask

task automatic tc_late_checks(input bit content);
  tc_drain(1000);
  u_tc.compare_all();
  check(u_tc.stream_errors == 0, "every beat is a serial bit, in order");
  if (content) begin
    check(u_tc.serial_errors == 0, $sformatf("%0d serial bit errors", u_tc.serial_errors));
    check(u_tc.align_failures == 0, "every lock's bits match the sent bits");
  end
  check(u_tc.timing_errors == 0, "tc_bit stable around every tc_clk edge");
endtask

task automatic test_tc_late_start();
  int starts;
  longint nominal;
  longint word;
  longint delay;
  longint since;
  longint worst;
  longint zero_clocks;
  longint lock_clocks;
  bit zero_seen;
  int failed_starts;
  starts = 6;
  void'($value$plusargs("starts=%d", starts));
  set_watchdog(2_000_000 + longint'(starts) * 5_000_000);
  start_up();
  tc_pass_carrier();
  nominal = longint'(TC_ACQ_SYM_WORD);
  tc_command(1'b0);
  tc_acq_group_write(4, 1'b0);
  u_tc.set_bit_period(u_ref.tc_bit_clocks(32.0e3));
  u_tc.content_check = 1'b1;
  failed_starts = 0;

  for (int k = 0; k < starts; k++) begin
    tc_acq_enable(1'b1);
    tc_serial_base = u_tc.serial_bits.size();
    delay = 20_000 + longint'($urandom_range(0, 60_000));
    wait_clocks(delay);
    tc_command(1'b1);

    // the symbol word in use until bit lock, or until it has read 0 for 20,000 clocks
    since = 0;
    worst = 0;
    zero_clocks = 0;
    zero_seen = 1'b0;
    lock_clocks = longint'(TC_LATE_LOCK_SYMBOLS) * 2000;
    while (tc_lock !== 1'b1 && since < lock_clocks && zero_clocks < 20_000) begin
      longint start;
      start = cycle;
      tc_sym_word_read(word);
      if (word == 0) zero_seen = 1'b1;
      zero_clocks = (word == 0) ? zero_clocks + 64 : 0;
      if (word - nominal > worst) worst = word - nominal;
      if (nominal - word > worst) worst = nominal - word;
      wait_clocks(64 - (cycle - start < 64 ? cycle - start : 64));
      since = since + 64;
    end
    $display("start %0d: command %0d clocks after EN, bit lock %0d after %0d symbols, symbol word off by up to %.2f %%",
             k, delay, tc_lock, since / 2000, 100.0 * $itor(worst) / $itor(nominal));
    check(!zero_seen, $sformatf("start %0d: the symbol word in use read 0", k));
    check($itor(worst) <= TC_LATE_WORD_SPAN * $itor(nominal), $sformatf(
          "start %0d: symbol word %.1f %% off the rate", k, 100.0 * $itor(worst) / $itor(nominal)));
    check(tc_lock === 1'b1, $sformatf("start %0d: no bit lock within %0d symbols of the command", k,
                                      since / 2000));
    if (tc_lock !== 1'b1 || zero_seen) failed_starts++;
    else tc_wait_bits(64, 200_000);

    tc_acq_enable(1'b0);
    tc_command(1'b0);
    wait_clocks(100);
  end
  $display("%0d of %0d starts failed", failed_starts, starts);
  tc_late_checks(1'b1);
endtask
