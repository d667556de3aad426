// meas_pps_*: PPS snapshots of a locked carrier, 1 ms apart. About 0.52 M clocks.
// meas_sw: software latches, a latch in the clock of a PPS latch and next to it, overrun, a
// latch in the clock of a SEQ read and EN cleared with a snapshot unread. About 0.39 M clocks.

// The DOPPLER word is checked exactly against the NCO word, and against the generator only for
// gross errors, because the loop's frequency wanders by a few tens of Hz in these runs.
localparam real MEAS_DOPPLER_TOL_HZ = 100.0;
localparam real MEAS_RATE_HZ_S = 1.0e3;
localparam int MEAS_TRACK_D = 3;

longint unsigned meas_lock_start_cycle = 0;

// Carrier with a 1 kHz/s ramp, preset on the offset and locked on one 1 kHz set at d = 3, so
// the loop has settled well within a few ms of lock.
task automatic meas_carrier_lock(input real offset_hz);
  cpll_setup_t setup;
  longint unsigned lock_clocks;
  uplink_carrier(0.5, offset_hz, MEAS_RATE_HZ_S, 999.0);
  ddc_enable();
  setup = cpll_default(offset_hz);
  setup.track_bl_hz = 1000.0;
  setup.track_d = MEAS_TRACK_D;
  cpll_write(setup);
  commit((1 << RBX_GRP_DDC) | (1 << RBX_GRP_CPLL), 2000);
  wait_lock(900_000, lock_clocks);
  $display("carrier lock after %0d clocks at %.0f Hz", lock_clocks, offset_hz);
endtask

// Doppler of a snapshot against the generator in the latch clock. The rate is printed only,
// because the third-order loop's rate integrator swings widely about the true rate at this
// bandwidth, and RATE is checked exactly against the loop's own status word instead.
task automatic meas_check_doppler(input meas_words_t words, input real offset_hz,
                                  input string what);
  longint tag;
  real seen_hz;
  real truth_hz;
  real rate;
  tag = meas_words_tag(words);
  seen_hz = u_ref.fcw_to_hz(meas_words_doppler(words));
  truth_hz = offset_hz + MEAS_RATE_HZ_S * ($itor(cycle) - $itor(meas_tag - tag) - $itor(
      meas_lock_start_cycle)) / FS_HZ;
  rate = u_ref.meas_rate_hz_s(meas_words_rate(words), MEAS_TRACK_D);
  $display("%s: Doppler %.1f Hz (generator %.1f Hz), rate %.1f Hz/s (generator %.1f Hz/s)", what,
           seen_hz, truth_hz, rate, MEAS_RATE_HZ_S);
  check(seen_hz - truth_hz < MEAS_DOPPLER_TOL_HZ && truth_hz - seen_hz < MEAS_DOPPLER_TOL_HZ,
        $sformatf("%s: Doppler %.1f Hz, generator %.1f Hz", what, seen_hz, truth_hz));
endtask

// waits until the model has counted a number of latches, then a few clocks for the event
task automatic meas_wait_count(input int count, input longint unsigned max_clocks,
                               input string what);
  longint unsigned start;
  start = cycle;
  while (meas_latches < count) begin
    @(posedge clk);
    if (cycle - start > max_clocks) fail($sformatf("%s: no latch within %0d clocks", what,
                                                   max_clocks));
  end
  wait_clocks(4);
endtask

task automatic meas_wait_latch(input longint unsigned max_clocks, input string what);
  meas_wait_count(meas_latches + 1, max_clocks, what);
endtask

task automatic test_meas_pps(input real offset_hz);
  meas_words_t words[4];
  logic [31:0] flags;
  set_watchdog(1_500_000);
  start_up();
  meas_lock_start_cycle = cycle;
  meas_carrier_lock(offset_hz);
  wait_clocks(64_000);

  reg_write(RBX_SYS_IRQ_EN, 32'd1 << RBX_FLAG_MEAS_LATCH);
  meas_enable(1'b1, 1'b1, 1'b0);
  clear_flags();
  meas_pps_start(333.3);
  for (int k = 0; k < 4; k++) begin
    string what;
    int count;
    logic [31:0] rate_word;
    what  = $sformatf("PPS snapshot %0d", k);
    count = meas_latches + 1;

    // RATE_LO and then RATE_HI of the carrier loop read in the latch clock itself
    if (k == 1 || k == 2) begin
      meas_wait_tag(meas_words_tag(words[k-1]) + MEAS_PPS_CLOCKS - 2);
      stat_read(RBX_BLK_CPLL, (k == 1) ? RBX_CPLL_S_RATE_LO : RBX_CPLL_S_RATE_HI, rate_word);
    end
    meas_wait_count(count, MEAS_PPS_CLOCKS + 2000, what);
    check(meas_irq_rise_tag == meas_snap.tag + 2, $sformatf(
          "%s: irq rose in clock %0d, latch clock %0d", what, meas_irq_rise_tag, meas_snap.tag));
    meas_read_check(what, words[k]);
    read_flags(flags);
    check(flags[RBX_FLAG_MEAS_LATCH], $sformatf("%s: FLAGS.MEAS_LATCH set", what));
    check(!flags[RBX_FLAG_MEAS_OVERRUN], $sformatf("%s: no overrun", what));
    clear_flags();
    meas_check_doppler(words[k], offset_hz, what);
    if (k == 1 || k == 2)
      check(words[k].word[(k == 1) ? RBX_MEAS_S_RATE_LO : RBX_MEAS_S_RATE_HI] == rate_word,
            $sformatf("%s: RATE word 0x%08h, the carrier loop's read in the latch clock 0x%08h",
                      what, words[k].word[(k == 1) ? RBX_MEAS_S_RATE_LO : RBX_MEAS_S_RATE_HI],
                      rate_word));
    if (k > 0) begin
      check(meas_words_tag(words[k]) - meas_words_tag(words[k-1]) == MEAS_PPS_CLOCKS, $sformatf(
            "%s: TAG advanced by %0d clocks, PPS period %0d", what,
            meas_words_tag(words[k]) - meas_words_tag(words[k-1]), MEAS_PPS_CLOCKS));
      check(words[k].word[RBX_MEAS_S_SEQ][15:0] == words[k-1].word[RBX_MEAS_S_SEQ][15:0] + 16'd1,
            $sformatf("%s: sequence numbers consecutive", what));
      meas_check_interval(words[k-1], words[k], carrier_locked(), what);
    end
  end
  u_pps.stop();
  check(carrier_locked(), "carrier lock held");
endtask

// Starts the write of COMMIT so that its access phase falls in clock tag - 1 and the software
// latch in clock tag. Called in a clock, the bus model sets up in the next clock and the access
// phase is the one after.
task automatic meas_sw_latch_at(input longint tag);
  meas_wait_tag(tag - 3);
  meas_sw_latch();
endtask

// SEQ read with its access phase in clock tag
task automatic meas_seq_read_at(input longint tag, output logic [31:0] seq);
  meas_wait_tag(tag - 2);
  stat_read(RBX_BLK_MEAS, RBX_MEAS_S_SEQ, seq);
endtask

task automatic test_meas_sw();
  meas_words_t words;
  meas_snap_t snap;
  logic [31:0] flags;
  logic [31:0] seq;
  logic [31:0] state;
  longint pps_latch;
  int latches_before;
  int offsets[3] = '{0, -1, 1};
  set_watchdog(1_200_000);
  start_up();

  // reset values
  meas_read(words);
  foreach (words.word[k])
    if (k != RBX_MEAS_S_STATE)
      check(words.word[k] == '0, $sformatf("word %0d reads 0x%08h after reset", k, words.word[k]));

  // A carrier loop in pull-in keeps the NCO word moving, which is all P needs.
  uplink_carrier(0.5, 37.0e3, 0.0, 999.0);
  ddc_enable();
  cpll_write(cpll_default(36.0e3));
  commit((1 << RBX_GRP_DDC) | (1 << RBX_GRP_CPLL), 2000);
  wait_clocks(2000);

  // software latch, seen by a read right after the COMMIT write
  cfg_write(RBX_BLK_MEAS, RBX_MEAS_W_CTRL,
            (32'd1 << RBX_MEAS_CTRL_EN) | (32'd1 << RBX_MEAS_CTRL_SW_LATCH));
  clear_flags();
  latches_before = meas_latches;
  reg_write(RBX_SYS_COMMIT, 32'd1 << RBX_GRP_MEAS);
  stat_read(RBX_BLK_MEAS, RBX_MEAS_S_SEQ, seq);
  check(meas_latches == latches_before + 1, "software latch in the clock after the COMMIT write");
  check(seq[15:0] == 16'd1 && seq[RBX_MEAS_SEQ_SW] && !seq[RBX_MEAS_SEQ_PPS] &&
            !seq[RBX_MEAS_SEQ_LOST], $sformatf("first software snapshot SEQ 0x%08h", seq));
  meas_read_check("software snapshot 1", words);
  read_flags(flags);
  check(flags[RBX_FLAG_MEAS_LATCH] && !flags[RBX_FLAG_MEAS_OVERRUN],
        $sformatf("FLAGS 0x%08h after a software snapshot", flags));

  // overrun: two latches with no SEQ read between
  clear_flags();
  meas_sw_latch();
  wait_clocks(10);
  meas_sw_latch();
  wait_clocks(10);
  stat_read(RBX_BLK_MEAS, RBX_MEAS_S_STATE, state);
  check(state[RBX_MEAS_STATE_UNREAD], "STATE.UNREAD before SEQ is read");
  read_flags(flags);
  check(flags[RBX_FLAG_MEAS_OVERRUN], "FLAGS.MEAS_OVERRUN after a latch over an unread snapshot");
  meas_read_check("snapshot over an unread one", words);
  check(words.word[RBX_MEAS_S_SEQ][RBX_MEAS_SEQ_LOST], "LOST set in the replacing snapshot");
  stat_read(RBX_BLK_MEAS, RBX_MEAS_S_STATE, state);
  check(!state[RBX_MEAS_STATE_UNREAD], "STATE.UNREAD clear after SEQ is read");
  clear_flags();
  meas_sw_latch();
  wait_clocks(10);
  read_flags(flags);
  check(!flags[RBX_FLAG_MEAS_OVERRUN], "no overrun once SEQ was read");
  meas_read_check("snapshot after a read", words);

  // EN cleared: the unread snapshot counts as read
  meas_sw_latch();
  wait_clocks(10);
  meas_enable(1'b0, 1'b0, 1'b0);
  clear_flags();
  meas_enable(1'b1, 1'b0, 1'b1);
  wait_clocks(10);
  read_flags(flags);
  check(!flags[RBX_FLAG_MEAS_OVERRUN], "no overrun after EN was cleared");
  meas_read_check("snapshot after EN was cleared", words);

  // PPS ignored while PPS_EN is clear
  latches_before = meas_latches;
  meas_pps_start(211.1);
  wait_clocks(MEAS_PPS_CLOCKS + 1000);
  meas_read(words);
  check(meas_latches == latches_before && words.word[RBX_MEAS_S_SEQ][15:0] == 16'(meas_num),
        "no PPS snapshot while PPS_EN is clear");

  // PPS and software latch in one clock, then one clock before and one after the PPS latch
  cfg_write(RBX_BLK_MEAS, RBX_MEAS_W_CTRL,
            (32'd1 << RBX_MEAS_CTRL_EN) | (32'd1 << RBX_MEAS_CTRL_PPS_EN));
  commit(1 << RBX_GRP_MEAS, 100);
  meas_wait_latch(MEAS_PPS_CLOCKS + 2000, "first PPS snapshot");
  meas_read_check("first PPS snapshot", words);
  pps_latch = meas_snap.tag + MEAS_PPS_CLOCKS;
  cfg_write(RBX_BLK_MEAS, RBX_MEAS_W_CTRL,
            (32'd1 << RBX_MEAS_CTRL_EN) | (32'd1 << RBX_MEAS_CTRL_PPS_EN) |
            (32'd1 << RBX_MEAS_CTRL_SW_LATCH));
  foreach (offsets[k]) begin
    string what;
    int offset;
    offset = offsets[k];
    what = $sformatf("software latch %0d clock(s) from the PPS latch", offset);
    clear_flags();
    latches_before = meas_latches;
    meas_sw_latch_at(pps_latch + offset);
    wait_clocks(MEAS_PPS_CLOCKS / 2);
    if (offset == 0) begin
      check(meas_latches == latches_before + 1 && meas_snap.tag == pps_latch && meas_snap.sw &&
                meas_snap.pps, $sformatf("%s: one snapshot with PPS and SW (model)", what));
    end else begin
      check(meas_latches == latches_before + 2, $sformatf("%s: two snapshots (model)", what));
    end
    meas_read_check(what, words);
    read_flags(flags);
    check(flags[RBX_FLAG_MEAS_OVERRUN] == (offset != 0), $sformatf(
          "%s: FLAGS.MEAS_OVERRUN %0d", what, flags[RBX_FLAG_MEAS_OVERRUN]));
    pps_latch += MEAS_PPS_CLOCKS;
  end

  // a PPS latch in the clock of a SEQ read: the read returns the old snapshot and marks it read
  clear_flags();
  snap = meas_snap;
  meas_seq_read_at(pps_latch, seq);
  check(seq[15:0] == 16'(snap.num), $sformatf(
        "SEQ read in the latch clock returns the old NUM %0d, read 0x%08h", snap.num, seq));
  wait_clocks(10);
  read_flags(flags);
  check(flags[RBX_FLAG_MEAS_LATCH] && !flags[RBX_FLAG_MEAS_OVERRUN],
        "latch in the clock of a SEQ read is no overrun");
  stat_read(RBX_BLK_MEAS, RBX_MEAS_S_STATE, state);
  check(state[RBX_MEAS_STATE_UNREAD], "the new snapshot is unread");
  meas_read_check("snapshot after a latch in the clock of a SEQ read", words);
  u_pps.stop();

  // every latch and overrun the model counted
  $display("%0d snapshots, %0d overruns", meas_latches, meas_overruns);
endtask
