// xnco_disable_held, xnco_write_after_take: commit orders around a held apply

// distances of commit A to the apply that it holds
localparam int XO_DISTANCES[6] = '{2, 5, 9, 13, 17, 21};

// clock at which the uplink step changes, less the apply clock of its word
int xo_move_offset = 0;

// clocks from the take of an M/N commit to the apply that it holds
int xo_hold_latency = 0;

// reads of COMMIT: access clock and the XNCO pending bit
longint xo_read_clock[$];
bit xo_read_pending[$];

always @(negedge clk) begin
  if (xm_watch && psel === 1'b1 && penable === 1'b1 && pwrite === 1'b0 &&
      paddr == RBX_SYS_COMMIT && pready === 1'b1) begin
    xo_read_clock.push_back(longint'(cycle));
    xo_read_pending.push_back(prdata[RBX_GRP_XNCO] === 1'b1);
  end
end

// first clock in [from, to] at which the uplink NCO step differs from the clock before, or -1
function automatic longint xo_step_change(input longint from, input longint to);
  for (longint t = from; t <= to; t++) begin
    if (xm_up[xm_slot(t)] - xm_up[xm_slot(t-1)] != xm_up[xm_slot(t-1)] - xm_up[xm_slot(t-2)])
      return t;
  end
  return -1;
endfunction

task automatic xo_next_word(output longint word);
  longint start;
  start = longint'(cycle);
  do @(negedge clk); while (u_dut.cpll_freq_new !== 1'b1 && longint'(cycle) - start < 4 * XM_DUMP);
  if (u_dut.cpll_freq_new !== 1'b1) fail("no carrier word within four dumps");
  word = longint'(cycle);
endtask

// Apply clock of the word issued at `word`, seen where the uplink step changes. The tracking loop
// changes its word at every dump, so every apply shows.
task automatic xo_apply_seen(input longint word, output longint apply);
  longint moved;
  while (longint'(cycle) < word + XM_APPLY + XM_HOLD_MAX + xo_move_offset + 4) @(negedge clk);
  moved = xo_step_change(word + XM_APPLY + xo_move_offset,
                         word + XM_APPLY + XM_HOLD_MAX + xo_move_offset + 2);
  apply = (moved < 0) ? -1 : moved - xo_move_offset;
endtask

// The step change of an apply that nothing holds, then the hold of an M commit taken 11 clocks
// before its apply.
task automatic xo_calibrate();
  longint word;
  longint moved;
  longint apply;
  longint take;
  xm_op_t op;
  xo_next_word(word);
  while (longint'(cycle) < word + XM_APPLY + 40) @(negedge clk);
  moved = xo_step_change(word + XM_APPLY - 8, word + XM_APPLY + 38);
  if (moved < 0) fail("no step change of the uplink NCO after a carrier word");
  xo_move_offset = int'(moved - (word + XM_APPLY));

  op.m = xm_next_m(1, xm_m);
  op.n = xm_n;
  op.coherent = 1'b1;
  xo_next_word(word);
  xm_issue(op, word + XM_APPLY - 12);
  take = xm_takes[xm_takes.size()-1];
  xo_apply_seen(word, apply);
  if (apply < 0) fail("no apply seen after the calibration commit");
  xo_hold_latency = int'(apply - take);
  $display("uplink step changes %0d clocks after the apply, apply %0d clocks after an M commit that holds it",
           xo_move_offset, xo_hold_latency);
  check(apply > word + XM_APPLY && xo_hold_latency <= XM_READY + 1, $sformatf(
        "M commit taken %0d clocks before the apply: apply at %0d, due at %0d", word + XM_APPLY -
        take, apply, word + XM_APPLY));
  wait_clocks(400);
endtask

// ---------------------------------------------------------------------
// commit sequence A

int xo_disable_trials = 0;
int xo_disable_late = 0;
int xo_disable_deferred = 0;

// Commit A (new M) is taken `distance` clocks before an apply, B (EN cleared) `late` clocks after
// A, and C (back into coherent mode) right behind B's take.
task automatic xo_disable_trial(input int distance, input int late, input int step);
  logic [12:0] addrs[$];
  logic [31:0] words[$];
  int idles[$];
  longint word;
  longint access_a;
  longint access_b;
  longint access_c;
  longint take_a;
  longint take_b;
  longint take_c;
  longint apply;
  longint first_read;
  xm_op_t op;
  bit err;
  bit retried;
  string label;
  int reads_before;

  op.m = xm_next_m(step, xm_m);
  op.n = xm_n;
  op.coherent = 1'b1;
  label = $sformatf("M %0d taken %0d before the apply, EN cleared %0d after it, then coherent",
                    op.m, distance, late);

  xo_next_word(word);
  access_a = word + XM_APPLY - distance - 1;
  while (access_a - 4 <= longint'(cycle)) begin
    access_a += XM_DUMP;
    word += XM_DUMP;
  end
  access_b = access_a + late;

  // M, COMMIT, CTRL with EN clear, COMMIT, CTRL coherent, COMMIT
  addrs = '{u_ref.cfg_addr(RBX_BLK_XNCO, RBX_XNCO_W_M), RBX_SYS_COMMIT,
            u_ref.cfg_addr(RBX_BLK_XNCO, RBX_XNCO_W_CTRL), RBX_SYS_COMMIT,
            u_ref.cfg_addr(RBX_BLK_XNCO, RBX_XNCO_W_CTRL), RBX_SYS_COMMIT};
  words = '{32'(op.m), 32'd1 << RBX_GRP_XNCO, 32'd0, 32'd1 << RBX_GRP_XNCO,
            (32'd1 << RBX_XNCO_CTRL_EN) | (32'd1 << RBX_XNCO_CTRL_COHERENT),
            32'd1 << RBX_GRP_XNCO};
  idles = '{0, 0, int'(access_b - access_a - 4), 0, 0, 0};
  while (longint'(cycle) < access_a - 4) @(negedge clk);
  reads_before = xo_read_clock.size();
  u_apb.write_burst(addrs, words, idles, err);
  u_ref.commits_taken(1 << RBX_GRP_XNCO);
  check(!u_apb.burst_err[0] && !u_apb.burst_err[2], $sformatf(
        "%s: M or EN-clear word refused (PSLVERR %0d %0d)", label, u_apb.burst_err[0],
        u_apb.burst_err[2]));
  check(xm_access[xm_access.size()-3] == access_a && xm_access[xm_access.size()-2] == access_b,
        $sformatf("%s: COMMIT accesses at %0d and %0d, planned %0d and %0d", label, xm_access[
                  xm_access.size()-3], xm_access[xm_access.size()-2], access_a, access_b));

  // A refused coherent word means B was still pending in the clock after its access, which only
  // an apply in that clock allows. The word and its commit then go again at once.
  retried = u_apb.burst_err[4];
  if (retried) begin
    addrs = '{u_ref.cfg_addr(RBX_BLK_XNCO, RBX_XNCO_W_CTRL), RBX_SYS_COMMIT};
    words = '{(32'd1 << RBX_XNCO_CTRL_EN) | (32'd1 << RBX_XNCO_CTRL_COHERENT),
              32'd1 << RBX_GRP_XNCO};
    idles = '{0, 0};
    u_apb.write_burst(addrs, words, idles, err);
    u_ref.commits_taken(1 << RBX_GRP_XNCO);
    check(!err, $sformatf("%s: coherent word refused twice", label));
  end
  access_c = xm_access[xm_access.size()-1];

  // the COMMIT read back right behind the last write, until the group clears
  do begin
    logic [31:0] data;
    reg_read(RBX_SYS_COMMIT, data);
  end while (xo_read_pending[xo_read_pending.size()-1] &&
             longint'(cycle) - access_c < 4 * XM_DUMP);
  first_read = xo_read_clock[reads_before];
  check(!xo_read_pending[xo_read_pending.size()-1], $sformatf(
        "%s: coherent commit still pending %0d clocks after its access", label, longint'(cycle) -
        access_c));

  // takes: A from the ratio in force, B and C from the apply seen
  xo_apply_seen(word, apply);
  xm_observe_take(access_a, op, take_a);
  take_b = access_b + 1;
  if (take_b == apply) take_b++;
  take_c = access_c + 1;
  if (take_c == apply) take_c++;

  // The take of a CTRL-only commit shows nowhere but in COMMIT, which a read clears a clock after
  // the take at the earliest. A commit left pending past the apply is given the latest take that
  // the reads allow, and so is one whose result could not come within the hold and whose apply
  // fell before the first read.
  if (xo_read_pending[reads_before]) begin
    for (int k = reads_before; k < xo_read_pending.size(); k++)
    if (!xo_read_pending[k] && take_c <= access_c + 2) take_c = xo_read_clock[k] - 1;
    xo_disable_deferred++;
  end else if (apply > access_c && apply < first_read &&
               access_c + 1 + xo_hold_latency > word + XM_APPLY + XM_HOLD_MAX) begin
    take_c = apply + 1;
    xo_disable_deferred++;
  end
  check(!retried || access_b + 1 == apply, $sformatf(
        "%s: coherent word at clock %0d refused, commit B accessed at %0d and the apply at %0d",
        label, access_b + 2, access_b, apply));
  if (apply >= 0 && access_b < apply) xo_disable_late++;
  if (verbose)
    $display("  %s: word %0d, apply %0d (due %0d), takes %0d %0d %0d, first read %0d pending %0d%s",
             label, word, apply, word + XM_APPLY, take_a, take_b, take_c, first_read,
             xo_read_pending[reads_before], retried ? ", coherent word again" : "");

  xm_takes.push_back(take_a);
  xm_rerun.push_back(take_a);
  xm_takes.push_back(take_b);
  xm_left.push_back(take_b);
  xm_takes.push_back(take_c);
  xm_rerun.push_back(take_c);
  xm_m = op.m;
  xm_coherent = 1'b1;
  xm_check_group(label, 1'b1);
  xo_disable_trials++;
endtask

// The same commit with EN cleared, accessed in the clock before the apply that A releases, and
// COMMIT read in the very next transfer. The read falls in the clock after the one that may take
// the commit, so a clear bit there means the commit was taken on the apply clock.
task automatic xo_disable_on_apply(input int distance, input int step);
  logic [12:0] addrs[$];
  logic [31:0] words[$];
  int idles[$];
  longint word;
  longint access_a;
  longint access_b;
  longint take_a;
  longint apply;
  logic [31:0] data;
  xm_op_t op;
  bit err;
  bit read_err;

  op.m = xm_next_m(step, xm_m);
  op.n = xm_n;
  op.coherent = 1'b1;
  xo_next_word(word);
  access_a = word + XM_APPLY - distance - 1;
  while (access_a - 4 <= longint'(cycle)) begin
    access_a += XM_DUMP;
    word += XM_DUMP;
  end
  access_b = access_a + xo_hold_latency;

  addrs = '{u_ref.cfg_addr(RBX_BLK_XNCO, RBX_XNCO_W_M), RBX_SYS_COMMIT,
            u_ref.cfg_addr(RBX_BLK_XNCO, RBX_XNCO_W_CTRL)};
  words = '{32'(op.m), 32'd1 << RBX_GRP_XNCO, 32'd0};
  idles = '{0, 0, 8};
  while (longint'(cycle) < access_a - 4) @(negedge clk);
  u_apb.write_burst(addrs, words, idles, err);
  check(!err, $sformatf("M %0d taken %0d before the apply: a shadow word refused", op.m,
                        distance));
  while (longint'(cycle) < access_b - 2) @(negedge clk);
  u_apb.write_then_read(RBX_SYS_COMMIT, 32'd1 << RBX_GRP_XNCO, RBX_SYS_COMMIT, err, data,
                        read_err);
  u_ref.commits_taken(1 << RBX_GRP_XNCO);
  xm_observe_take(access_a, op, take_a);
  xo_apply_seen(word, apply);
  $display("EN cleared with its access at clock %0d, apply at %0d: COMMIT reads %0d at %0d",
           xm_access[xm_access.size()-1], apply, data[RBX_GRP_XNCO], access_b + 2);
  check(xm_access[xm_access.size()-1] == access_b && apply == access_b + 1, $sformatf(
        "EN-clear commit accessed at %0d, apply at %0d, planned %0d and %0d", xm_access[
        xm_access.size()-1], apply, access_b, access_b + 1));
  check(data[RBX_GRP_XNCO], $sformatf(
        "EN-clear commit accessed at clock %0d no longer pending at %0d, so taken on the apply clock %0d",
        access_b, access_b + 2, apply));

  xm_m = op.m;
  wait_clocks(200);
  xnco_write(1'b1, 1'b1, xm_m, xm_n, XM_NONCOHERENT_HZ);
  commit(1 << RBX_GRP_XNCO, 100);
  wait_clocks(400);
endtask

task automatic test_xnco_disable_held();
  longint unsigned checks_before;
  int step;
  set_watchdog(1_500_000);
  xm_start_track(XM_OFFSET_HZ, 0.0);
  checks_before = u_dut.u_turnaround_chk.check_count;
  xm_watch = 1'b1;
  xo_calibrate();
  step = 0;
  foreach (XO_DISTANCES[k]) begin
    for (int late = xo_hold_latency - 8; late <= xo_hold_latency + 1; late++) begin
      if (late < 8) continue;
      xo_disable_trial(XO_DISTANCES[k], late, step++);
    end
  end
  foreach (XO_DISTANCES[k]) if (k % 2 == 0) xo_disable_on_apply(XO_DISTANCES[k], step++);
  xm_watch = 1'b0;
  $display("%0d sequences, %0d with EN cleared before the held apply, %0d coherent commits left pending, %0d failed",
           xo_disable_trials, xo_disable_late, xo_disable_deferred, xm_fail_groups);
  check(xo_disable_late >= 20, $sformatf("%0d sequences with EN cleared in a held apply",
                                         xo_disable_late));
  check(carrier_locked(), "carrier lock held");
  check(u_dut.u_turnaround_chk.check_count - checks_before > 64'd10_000, $sformatf(
        "%0d clocks checked by the turnaround checker", u_dut.u_turnaround_chk.check_count -
        checks_before));
endtask

// ---------------------------------------------------------------------
// commit sequence B

// Take of an M/N commit accessed at `access` near the held apply at `apply`: the next clock, one
// later on the apply clock, and the clock after the apply when its result could not come within
// the hold limit of the apply due at `due`.
function automatic longint xo_expected_take(input longint access, input longint apply,
                                            input longint due);
  longint take;
  take = access + 1;
  if (take == apply) return apply + 1;
  if (take < apply && take + xo_hold_latency > due + XM_HOLD_MAX) return apply + 1;
  return take;
endfunction

int xo_take_trials = 0;
int xo_take_cases = 0;

// Commit X (new N) holds the apply by `hold` clocks, Y (new N) has its access `shift` clocks after
// the clock before that apply, and the M word of Z follows in the clock after Y's expected take.
task automatic xo_take_trial(input int hold, input int shift, input int step);
  logic [12:0] addrs[$];
  logic [31:0] words[$];
  int idles[$];
  longint word;
  longint next_word;
  longint apply_due;
  longint access_x;
  longint access_y;
  longint access_m;
  longint take_x;
  longint take_y;
  longint take_z;
  longint expected_y;
  longint apply;
  xm_op_t op_x;
  xm_op_t op_y;
  xm_op_t op_z;
  bit err;
  string label;

  op_x.m = xm_m;
  op_x.n = xm_next_n(step, xm_n);
  op_x.coherent = 1'b1;
  op_y.m = xm_m;
  op_y.n = xm_next_n(step + 1, op_x.n);
  op_y.coherent = 1'b1;
  op_z.m = xm_next_m(step, xm_m);
  op_z.n = op_y.n;
  op_z.coherent = 1'b1;

  xo_next_word(word);
  apply_due = word + XM_APPLY + hold;
  access_x = apply_due - xo_hold_latency - 1;
  while (access_x - 4 <= longint'(cycle)) begin
    access_x += XM_DUMP;
    apply_due += XM_DUMP;
    word += XM_DUMP;
  end
  access_y = apply_due - 1 + shift;
  expected_y = xo_expected_take(access_y, apply_due, word + XM_APPLY);
  access_m = expected_y + 1;
  label = $sformatf("N %0d held %0d, N %0d accessed %0d from the apply, M %0d", op_x.n, hold,
                    op_y.n, access_y - apply_due, op_z.m);

  // N, COMMIT, N, COMMIT, M, COMMIT
  addrs = '{u_ref.cfg_addr(RBX_BLK_XNCO, RBX_XNCO_W_N), RBX_SYS_COMMIT,
            u_ref.cfg_addr(RBX_BLK_XNCO, RBX_XNCO_W_N), RBX_SYS_COMMIT,
            u_ref.cfg_addr(RBX_BLK_XNCO, RBX_XNCO_W_M), RBX_SYS_COMMIT};
  words = '{32'(op_x.n), 32'd1 << RBX_GRP_XNCO, 32'(op_y.n), 32'd1 << RBX_GRP_XNCO, 32'(op_z.m),
            32'd1 << RBX_GRP_XNCO};
  idles = '{0, 0, int'(access_y - access_x - 4), 0, int'(access_m - access_y - 2), 0};
  while (longint'(cycle) < access_x - 4) @(negedge clk);
  u_apb.write_burst(addrs, words, idles, err);
  u_ref.commits_taken(1 << RBX_GRP_XNCO);
  check(!u_apb.burst_err[0] && !u_apb.burst_err[2], $sformatf(
        "%s: an N word refused (PSLVERR %0d %0d)", label, u_apb.burst_err[0], u_apb.burst_err[2]));
  check(xm_access[xm_access.size()-3] == access_x && xm_access[xm_access.size()-2] == access_y,
        $sformatf("%s: COMMIT accesses at %0d and %0d, planned %0d and %0d", label, xm_access[
                  xm_access.size()-3], xm_access[xm_access.size()-2], access_x, access_y));

  // takes from the ratio in force, the apply from the uplink step
  xm_observe_take(access_x, op_x, take_x);
  xm_observe_take(access_y, op_y, take_y);
  xo_apply_seen(word, apply);
  next_word = -1;
  foreach (xm_words[k]) if (next_word < 0 && xm_words[k] > word) next_word = xm_words[k];
  check(apply == apply_due, $sformatf("%s: apply at clock %0d, %0d expected from the calibration",
                                      label, apply, apply_due));
  check(take_y == xo_expected_take(access_y, apply, word + XM_APPLY), $sformatf(
        "%s: N commit accessed at clock %0d taken at %0d, apply at %0d", label, access_y, take_y,
        apply));

  // the M word: refused only up to the take before it, and taken by the commit after it
  if (access_m > take_y)
    check(!u_apb.burst_err[4], $sformatf(
          "%s: M word at clock %0d refused, the commit before accessed at %0d and taken at %0d, next carrier word at %0d",
          label, access_m, access_y, take_y, next_word));
  if (access_m == take_y + 1 && take_y == access_y + 2 && next_word == take_y + 2) xo_take_cases++;
  if (verbose)
    $display("  %s: word %0d, apply %0d, takes %0d %0d, M word at %0d PSLVERR %0d, next word %0d",
             label, word, apply, take_x, take_y, access_m, u_apb.burst_err[4], next_word);

  xm_takes.push_back(take_x);
  xm_rerun.push_back(take_x);
  xm_takes.push_back(take_y);
  xm_rerun.push_back(take_y);
  xm_n = op_y.n;
  if (!u_apb.burst_err[4]) begin
    xm_observe_take(xm_access[xm_access.size()-1], op_z, take_z);
    xm_takes.push_back(take_z);
    xm_rerun.push_back(take_z);
    xm_m = op_z.m;
    xm_check_group(label, 1'b1);
  end else begin
    // the shadow still holds the old M, so the ratio is written again in full
    wait_clocks(200);
    xnco_write(1'b1, 1'b1, xm_m, xm_n, XM_NONCOHERENT_HZ);
    commit(1 << RBX_GRP_XNCO, 100);
    wait_clocks(200);
  end
  xo_take_trials++;
endtask

task automatic test_xnco_write_after_take();
  longint unsigned checks_before;
  int step;
  set_watchdog(1_000_000);
  xm_start_track(XM_OFFSET_HZ, 0.0);
  checks_before = u_dut.u_turnaround_chk.check_count;
  xm_watch = 1'b1;
  xo_calibrate();
  step = 0;
  for (int hold = 11; hold <= 15; hold++) begin
    for (int shift = -1; shift <= 1; shift++) xo_take_trial(hold, shift, step++);
  end
  xo_take_trial(13, 0, step++);
  xo_take_trial(13, 0, step++);
  xm_watch = 1'b0;
  $display("%0d sequences, %0d with the commit taken two clocks after its access and two before a new word, %0d failed",
           xo_take_trials, xo_take_cases, xm_fail_groups);
  check(xo_take_cases >= 3, $sformatf(
        "%0d sequences with the take two clocks after the access and two clocks before a new word",
        xo_take_cases));
  check(carrier_locked(), "carrier lock held");
  check(u_dut.u_turnaround_chk.check_count - checks_before > 64'd5_000, $sformatf(
        "%0d clocks checked by the turnaround checker", u_dut.u_turnaround_chk.check_count -
        checks_before));
endtask
