// tc_false_lock_start, tc_false_lock_wait: the command of tc_late_start with one-symbol lock
// windows, which may declare bit lock on the bare carrier. tc_false_lock_start runs seven starts of
// 60,000 clocks of carrier. tc_false_lock_wait runs three and waits up to 600,000 clocks of carrier
// for such a lock, so that its fixed seed meets one.
// tc_false_lock_start 1.1e6 clocks, tc_false_lock_wait up to 2.2e6.

// The serial timing needs a symbol clock within a few percent of the rate while bit lock is high.
localparam real TC_LOCKED_WORD_SPAN = 0.05;

task automatic test_tc_false_lock_start();
  int starts;
  longint nominal;
  longint word;
  longint worst;
  int early_locks;
  int word_misses;
  int wait_lock;
  starts = 7;
  wait_lock = 0;
  void'($value$plusargs("starts=%d", starts));
  void'($value$plusargs("wait_lock=%d", wait_lock));
  set_watchdog(2_000_000 + longint'(starts) * (500_000 + longint'(wait_lock)));
  start_up();
  tc_pass_carrier();
  nominal = longint'(TC_ACQ_SYM_WORD);
  tc_command(1'b0);
  tc_acq_group_write(0, 1'b0);
  u_tc.set_bit_period(u_ref.tc_bit_clocks(32.0e3));
  u_tc.content_check = 1'b0;
  early_locks = 0;
  word_misses = 0;

  for (int k = 0; k < starts; k++) begin
    longint command_at;
    longint lock_at;
    longint since;
    int misses;
    int failures_before;
    tc_acq_enable(1'b1);
    tc_serial_base = u_tc.serial_bits.size();

    // bare carrier, where one-symbol windows may declare bit lock
    lock_at = -1;
    repeat (60_000) begin
      @(posedge clk);
      if (tc_lock === 1'b1 && lock_at < 0) lock_at = cycle;
    end
    if (wait_lock > 0) begin
      longint waited;
      waited = 0;
      if (tc_lock !== 1'b1) lock_at = -1;
      while (tc_lock !== 1'b1 && waited < longint'(wait_lock)) begin
        @(posedge clk);
        waited++;
      end
      if (tc_lock === 1'b1) begin
        if (lock_at < 0) lock_at = cycle;
        wait_clocks($urandom_range(0, 4000));
      end
    end
    if (tc_lock === 1'b1) early_locks++;
    else lock_at = -1;
    command_at = cycle;
    tc_command(1'b1);

    // the symbol word in use while bit lock is high, over the first 20 symbols of the command at
    // least and 20 symbols of lock, and on until bit lock is high
    failures_before = u_dut.u_tc_serial_chk.fail_count;
    worst = 0;
    misses = 0;
    since = 0;
    while ((since < 40_000 || lock_at < 0 || cycle - lock_at < 40_000 || tc_lock !== 1'b1) &&
           since < longint'(TC_LATE_LOCK_SYMBOLS) * 2000) begin
      longint start;
      start = cycle;
      if (tc_lock === 1'b1 && lock_at < 0) lock_at = cycle;
      if (tc_lock === 1'b1) begin
        tc_sym_word_read(word);
        if (tc_lock === 1'b1) begin
          if (word - nominal > worst) worst = word - nominal;
          if (nominal - word > worst) worst = nominal - word;
          if ($itor(word > nominal ? word - nominal : nominal - word) >
              TC_LOCKED_WORD_SPAN * $itor(nominal))
            misses++;
        end
      end
      wait_clocks(64 - (cycle - start < 64 ? cycle - start : 64));
      since = since + 64;
    end
    $display("start %0d: bit lock from %0d clocks after the command, symbol word under lock off by up to %.2f %%, %0d serial checker failures",
             k, lock_at < 0 ? 0 : lock_at - command_at, 100.0 * $itor(worst) / $itor(nominal),
             u_dut.u_tc_serial_chk.fail_count - failures_before);
    check(tc_lock === 1'b1, $sformatf("start %0d: no bit lock within %0d symbols of the command", k,
                                      TC_LATE_LOCK_SYMBOLS));
    check(misses == 0, $sformatf(
          "start %0d: symbol word in use %.1f %% off SYM_FREQ while bit lock was high", k,
          100.0 * $itor(worst) / $itor(nominal)));
    if (misses != 0) word_misses++;
    if (tc_lock === 1'b1) begin
      int target;
      target = u_tc.serial_bits.size() + 16;
      while (u_tc.serial_bits.size() < target && tc_lock === 1'b1) wait_clocks(64);
    end

    tc_acq_enable(1'b0);
    tc_command(1'b0);
    wait_clocks(100);
  end
  $display("%0d of %0d starts with bit lock high from the bare carrier, %0d with the symbol word off",
           early_locks, starts, word_misses);

  // A lock that began on the bare carrier carries noise bits ahead of the command, so the bits
  // are not compared with the sent bits.
  tc_late_checks(1'b0);
endtask
