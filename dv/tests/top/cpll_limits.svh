// cpll_settle_min, cpll_ratio_max, regs_cpll_limits: the carrier loop's SETTLE and K1 limits

localparam real CL_OFFSET_HZ = 120.0e3;
localparam real CL_WIDE_BL_HZ = 4000.0;
localparam int CL_SETTLE_MIN = 16;
localparam real CL_KN = 2.0 * 3.141592653589793 * 64.0e6 / (2.0 ** 40);

// STATE is polled this often while we wait for a step
localparam int CL_POLL_CLOCKS = 32;

// K1 as a loop gain, mantissa times 2^(16 - shift)
function automatic real cl_k1(input logic [31:0] word);
  int shift;
  real mantissa;
  shift = int'(word[RBX_CPLL_K_SHIFT_LSB+:RBX_CPLL_K_SHIFT_W]);
  mantissa = $itor(word[RBX_CPLL_K_MANT_W-1:0]);
  return mantissa * (2.0 ** (16 - shift));
endfunction

// one loop time constant 2.4 / (K1 kn) of a set, in clocks
function automatic real cl_tau_clocks(input real k1);
  return 2.4 / (k1 * CL_KN) * 64.0e6;
endfunction

// widest level k of the tracking set that is still narrower than the pull-in set
function automatic int cl_first_level(input real wide_k1, input real track_k1);
  int level;
  level = 0;
  for (int k = 0; k <= 7; k++) if (track_k1 * (4.0 ** k) < wide_k1) level = k;
  return level;
endfunction

typedef struct {
  int state;
  bit lock;
  bit track_set;
  int d;
  int steps;
} cl_state_t;

task automatic cl_read_state(output cl_state_t s);
  logic [31:0] word;
  stat_read(RBX_BLK_CPLL, RBX_CPLL_S_STATE, word);
  s.state = int'(word[RBX_CPLL_STATE_LSB+:3]);
  s.lock = word[RBX_CPLL_STATE_LOCK];
  s.track_set = word[RBX_CPLL_STATE_TRACK_SET];
  s.d = int'(word[RBX_CPLL_STATE_D_LSB+:4]);
  s.steps = int'(word[RBX_CPLL_STATE_STEP_LSB+:RBX_CPLL_STEP_W]);
endtask

// Pull-in set of CL_WIDE_BL_HZ at d = 3 and the tracking words given, SETTLE written, lock from a
// preset 100 Hz off. Then `watch` steps of the hand-over, each against the settling time of the
// set it leaves, and the tracking set when it is among them.
task automatic cl_lock_and_watch(input logic [31:0] track_k1, input real track_bl_hz,
                                 input int track_d, input int settle, input int watch,
                                 input string label);
  cpll_setup_t setup;
  logic [31:0] wide_k1;
  logic [31:0] k1;
  logic [31:0] k2;
  logic [31:0] k3;
  logic [31:0] readback;
  longint unsigned lock_clocks;
  longint unsigned lock_at;
  longint unsigned since;
  real wide;
  real track;
  real in_use;
  int level;
  int total_steps;
  cl_state_t s;
  cl_state_t previous;

  start_up();
  uplink_carrier(0.5, CL_OFFSET_HZ, 0.0, 80.0);
  ddc_enable();
  setup = cpll_default(CL_OFFSET_HZ + 100.0);
  setup.wide_bl_hz = CL_WIDE_BL_HZ;
  setup.wide_d = 3;
  setup.track_bl_hz = track_bl_hz;
  setup.track_d = track_d;
  cpll_write(setup);

  // tracking words after the set that cpll_write made, K1 first so no step is refused
  cpll_gains(track_bl_hz, track_d, k1, k2, k3);
  cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_TRACK_K1, track_k1);
  cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_TRACK_K2, k2);
  cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_TRACK_K3, k3);
  cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_HANDOVER, 32'(settle) << RBX_CPLL_SETTLE_LSB);
  reg_read(u_ref.cfg_addr(RBX_BLK_CPLL, RBX_CPLL_W_WIDE_K1), wide_k1);
  reg_read(u_ref.cfg_addr(RBX_BLK_CPLL, RBX_CPLL_W_HANDOVER), readback);
  check(readback == 32'(settle), $sformatf("%s: HANDOVER reads 0x%08h, %0d written", label, readback,
                                           settle));
  commit((1 << RBX_GRP_DDC) | (1 << RBX_GRP_CPLL), 2000);

  wide = cl_k1(wide_k1);
  track = cl_k1(track_k1);
  level = cl_first_level(wide, track);
  total_steps = level + 1;
  $display("%s: K1 wide %.1f, tracking %.4f, ratio %.1f, %0d steps to the tracking set", label,
           wide, track, wide / track, total_steps);

  wait_lock(900_000, lock_clocks);
  lock_at = cycle;
  $display("%s: carrier lock after %0d clocks", label, lock_clocks);

  cl_read_state(previous);
  check(previous.state == int'(RBX_CPLL_ST_LOCK) && previous.lock && previous.steps == 0 &&
            !previous.track_set && previous.d == 3, $sformatf(
        "%s: STATE at lock: state %0d lock %0d steps %0d track set %0d d %0d", label, previous.state,
        previous.lock, previous.steps, previous.track_set, previous.d));

  // each step against SETTLE time constants of the set in use, on a boundary of its dumps
  since = lock_at;
  in_use = wide;
  for (int step = 1; step <= watch; step++) begin
    real wait_clocks_expected;
    real dump_clocks;
    longint unsigned limit;
    int expected_d;
    bit onto_track;
    wait_clocks_expected = $itor(settle) * cl_tau_clocks(in_use);
    dump_clocks = (2.0 ** previous.d) * 8.0;
    limit = since + longint'(wait_clocks_expected + 3.0 * dump_clocks) + 2 * CL_POLL_CLOCKS;
    do begin
      wait_clocks(CL_POLL_CLOCKS);
      cl_read_state(s);
      if (!s.lock || !carrier_locked()) fail($sformatf("%s: lock lost while waiting for step %0d",
                                                       label, step));
    end while (s.steps == previous.steps && cycle < limit);

    onto_track = (step == total_steps);
    expected_d = onto_track ? track_d : ((3 + step < track_d) ? 3 + step : track_d);
    $display("%s: step %0d seen %0d clocks after the one before (%.0f expected), d %0d, tracking set %0d",
             label, step, cycle - since, wait_clocks_expected, s.d, s.track_set);
    check(s.steps == (step % (1 << RBX_CPLL_STEP_W)), $sformatf(
          "%s: STATE step count %0d after step %0d", label, s.steps, step));
    check(cycle - since + 2 * CL_POLL_CLOCKS >= longint'(wait_clocks_expected), $sformatf(
          "%s: step %0d after %0d clocks, %.0f time-constant clocks of the set in use", label, step,
          cycle - since, wait_clocks_expected));
    check(cycle < limit, $sformatf("%s: step %0d not seen %0d clocks after the one before", label,
                                   step, cycle - since));
    check(s.d == expected_d, $sformatf("%s: d %0d after step %0d, %0d expected", label, s.d, step,
                                       expected_d));
    check(s.track_set == onto_track, $sformatf("%s: TRACK_SET %0d after step %0d of %0d", label,
                                               s.track_set, step, total_steps));

    // K1 in force is not in the status words, so the next wait is that of the level the words give
    in_use = track * (4.0 ** (level - step + 1));
    since = cycle;
    previous = s;
  end

  // lock held on the set reached
  wait_clocks(longint'(2.0 * cl_tau_clocks(in_use)) + 20_000);
  cl_read_state(s);
  check(s.lock && s.state == int'(RBX_CPLL_ST_LOCK) && carrier_locked() &&
            s.steps == previous.steps, $sformatf(
        "%s: after the last step watched, state %0d lock %0d steps %0d", label, s.state, s.lock,
        s.steps));
endtask

// 4 kHz to 300 Hz at d = 5 through 1.2 kHz at d = 4, SETTLE 16
task automatic test_cpll_settle_min();
  logic [31:0] k1;
  logic [31:0] k2;
  logic [31:0] k3;
  set_watchdog(2_500_000);
  cpll_gains(300.0, 5, k1, k2, k3);
  cl_lock_and_watch(k1, 300.0, 5, CL_SETTLE_MIN, 2, "SETTLE 16");
endtask

// The tracking K1 is the pull-in K1 with 16 more in its shift, exactly 4^8 narrower, so the
// hand-over runs through levels 7 to 0. The levels below 250 Hz would take seconds, so only the
// first two steps are watched.
task automatic test_cpll_ratio_max();
  logic [31:0] k1;
  logic [31:0] k2;
  logic [31:0] k3;
  logic [31:0] track_k1;
  set_watchdog(2_500_000);
  cpll_gains(CL_WIDE_BL_HZ, 3, k1, k2, k3);
  track_k1 = k1 + (32'd16 << RBX_CPLL_K_SHIFT_LSB);
  cl_lock_and_watch(track_k1, CL_WIDE_BL_HZ / 65536.0, 11, CL_SETTLE_MIN, 2, "ratio 4^8");
endtask

// a refused write keeps the word it meets
task automatic cl_expect_refused(input int word, input logic [31:0] data, input string what);
  logic [31:0] old;
  logic [31:0] now;
  logic [12:0] addr;
  addr = u_ref.cfg_addr(RBX_BLK_CPLL, word);
  reg_read(addr, old);
  reg_write_expect(addr, data, 1'b1, what);
  reg_read(addr, now);
  check(now == old, $sformatf("%s: word %0d reads 0x%08h after the refused write, 0x%08h before",
                              what, word, now, old));
endtask

task automatic cl_expect_taken(input int word, input logic [31:0] data, input string what);
  logic [31:0] now;
  logic [12:0] addr;
  addr = u_ref.cfg_addr(RBX_BLK_CPLL, word);
  reg_write_expect(addr, data, 1'b0, what);
  reg_read(addr, now);
  check(now == data, $sformatf("%s: word %0d reads 0x%08h, 0x%08h written", what, word, now, data));
endtask

int cl_xnco_m = 240;

// Both K1 words, then a COMMIT of the carrier group together with the XNCO group, whose shadow M
// differs from the M in force. A refused COMMIT leaves both groups idle, so the disabled XNCO keeps
// its M.
task automatic cl_k1_commit(input logic [31:0] wide, input logic [31:0] track, input bit refused,
                            input string what);
  logic [31:0] data;
  logic [11:0] m_before;
  bit err;
  cl_expect_taken(RBX_CPLL_W_WIDE_K1, wide, what);
  cl_expect_taken(RBX_CPLL_W_TRACK_K1, track, what);
  cl_xnco_m = (cl_xnco_m == 880) ? 240 : 880;
  cfg_write(RBX_BLK_XNCO, RBX_XNCO_W_M, 32'(cl_xnco_m));
  m_before = u_dut.xnco_m;
  u_apb.write(RBX_SYS_COMMIT, (32'd1 << RBX_GRP_CPLL) | (32'd1 << RBX_GRP_XNCO), err);
  check(err == refused, $sformatf("%s: COMMIT PSLVERR %0d, expected %0d", what, err, refused));
  reg_read(RBX_SYS_COMMIT, data);
  check(!data[RBX_GRP_CPLL] && !data[RBX_GRP_XNCO], $sformatf(
        "%s: COMMIT reads 0x%08h after the write", what, data));
  wait_clocks(8);
  if (err) begin
    check(u_dut.xnco_m == m_before, $sformatf(
          "%s: XNCO M in force %0d after a refused COMMIT, %0d before", what, u_dut.xnco_m, m_before));
  end else begin
    u_ref.commits_taken((1 << RBX_GRP_CPLL) | (1 << RBX_GRP_XNCO));
    check(u_dut.xnco_m == 12'(cl_xnco_m), $sformatf("%s: XNCO M in force %0d, %0d committed", what,
                                                     u_dut.xnco_m, cl_xnco_m));
  end
  reg_read(u_ref.cfg_addr(RBX_BLK_CPLL, RBX_CPLL_W_WIDE_K1), data);
  check(data == wide, $sformatf("%s: WIDE_K1 reads 0x%08h after the COMMIT", what, data));
  reg_read(u_ref.cfg_addr(RBX_BLK_CPLL, RBX_CPLL_W_TRACK_K1), data);
  check(data == track, $sformatf("%s: TRACK_K1 reads 0x%08h after the COMMIT", what, data));
endtask

function automatic logic [31:0] cl_k_word(input int mantissa, input int shift);
  return (32'(shift) << RBX_CPLL_K_SHIFT_LSB) | 32'(mantissa);
endfunction

task automatic test_regs_cpll_limits();
  logic [31:0] data;
  set_watchdog(200_000);
  start_up();

  // SETTLE
  reg_read(u_ref.cfg_addr(RBX_BLK_CPLL, RBX_CPLL_W_HANDOVER), data);
  check(data == RBX_CPLL_HANDOVER_RESET, $sformatf("HANDOVER reads 0x%08h after reset", data));
  cl_expect_refused(RBX_CPLL_W_HANDOVER, 32'd15, "SETTLE 15");
  cl_expect_refused(RBX_CPLL_W_HANDOVER, 32'd0, "SETTLE 0");
  cl_expect_refused(RBX_CPLL_W_HANDOVER, 32'd1, "SETTLE 1");
  cl_expect_taken(RBX_CPLL_W_HANDOVER, 32'd255, "SETTLE 255");
  cl_expect_refused(RBX_CPLL_W_HANDOVER, 32'd15, "SETTLE 15 over 255");
  cl_expect_taken(RBX_CPLL_W_HANDOVER, 32'd16, "SETTLE 16");
  cl_expect_taken(RBX_CPLL_W_HANDOVER, 32'd17, "SETTLE 17");

  // K1 pair, checked on the COMMIT, K1 = mantissa 2^-shift
  cl_k1_commit(32'h0000_0000, 32'h0000_0000, 1'b0, "both K1 zero");
  cl_k1_commit(32'h0000_0000, 32'h0010_8000, 1'b1, "pull-in K1 zero");
  cl_k1_commit(32'h0000_8000, 32'h0000_0000, 1'b1, "tracking K1 zero");
  cl_k1_commit(32'h0000_8000, 32'h0010_8000, 1'b0, "pull-in K1 exactly 4^8 times");
  cl_k1_commit(cl_k_word(20000, 13), cl_k_word(40000, 30), 1'b0,
               "pull-in K1 exactly 4^8 times, other shifts");
  cl_k1_commit(32'h0000_8001, 32'h0010_8000, 1'b1, "pull-in K1 one LSB above 4^8 times");
  cl_k1_commit(cl_k_word(40000, 13), cl_k_word(40000, 30), 1'b1, "pull-in K1 2 x 4^8 times");
  cl_k1_commit(32'h0002_8000, 32'h0000_8000, 1'b0, "tracking K1 exactly 4 times");
  cl_k1_commit(32'h0002_8000, 32'h0000_8001, 1'b1, "tracking K1 one LSB above 4 times");
  cl_k1_commit(32'hFFC2_8000, 32'hFFC0_8000, 1'b0, "bits 31:22 of both K1 words set");
  cl_k1_commit(cl_k_word(39999, 14), cl_k_word(40000, 30), 1'b0, "pull-in K1 below 4^8 times");

  // after a refused COMMIT the shadow can be corrected and committed
  cl_k1_commit(32'h0000_8000, 32'h0000_0000, 1'b1, "tracking K1 zero again");
  cl_k1_commit(32'h0000_8000, 32'h0000_2000, 1'b0, "tracking K1 corrected");
  reg_read(u_ref.cfg_addr(RBX_BLK_CPLL, RBX_CPLL_W_HANDOVER), data);
  check(data == 32'd17, $sformatf("HANDOVER reads 0x%08h at the end", data));
endtask
