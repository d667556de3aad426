// xnco_pairs_track, xnco_pairs_held: pairs and triples of turnaround commits 4 to 30 clocks apart
// xnco_apply_limit: pairs whose second commit finds the apply held and leaves it too little time
// xnco_random: random ratios, modes and commit times against a model of the downlink NCO
// xnco_random_words: the same on carrier words over the whole 40-bit range

localparam int XM_RING = 8192;
localparam int XM_DUMP = 64;
localparam int XM_APPLY = 48;

// Limits of the turnaround specification. The divider's result is taken as ready 24 clocks after
// the take, and every deadline gets the two clocks of slack that sampling between edges needs.
localparam int XM_READY = 24;
localparam int XM_HOLD_MAX = 32;
localparam int XM_NO_WORD = 26;
localparam int XM_SLACK = 2;

// clocks checked after the deadline, and the part of them that the DAC monitor has settled on
localparam int XM_WINDOW = 256;
localparam int XM_DAC_SKIP = 64;

// Spread of the DAC phase against M/N times the uplink NCO phase. The old ratio would leave
// about 0.1 cycle over the window at these Doppler offsets.
localparam real XM_DAC_SPREAD = 0.002;

// the uplink is at this offset, and the non-coherent word somewhere else
localparam real XM_OFFSET_HZ = 150.0e3;
localparam real XM_NONCOHERENT_HZ = 210.0e3;

// Ratios of the directed groups. Any M over any N stays below five, so the downlink stays in the
// DAC monitor's passband.
localparam int XM_M_LIST[4] = '{240, 880, 1000, 480};
localparam int XM_N_LIST[4] = '{221, 749, 901, 400};

// closest commits with one and with two shadow words each
localparam int XM_MIN_GAP_ONE = 4;
localparam int XM_MIN_GAP_TWO = 6;
localparam int XM_MAX_GAP = 30;

// observation between edges
logic [RBX_NCO_W-1:0] xm_up[XM_RING];
logic [RBX_NCO_W-1:0] xm_dn[XM_RING];
logic [RBX_MN_W-1:0] xm_rem[XM_RING];
logic [2*RBX_MN_W-1:0] xm_mn[XM_RING];
bit xm_exact[XM_RING];
bit xm_known[XM_RING];
bit xm_ack[XM_RING];
bit xm_applied[XM_RING];
real xm_dac[XM_RING];
longint xm_words[$];
longint xm_access[$];
bit xm_watch = 1'b0;

always @(negedge clk) begin
  int slot;
  slot = int'(cycle % XM_RING);
  xm_up[slot] = u_dut.cpll_phase;
  xm_dn[slot] = u_dut.xnco_phase;
  xm_rem[slot] = u_dut.xnco_rem;
  xm_mn[slot] = {u_dut.xnco_m, u_dut.xnco_n};
  xm_exact[slot] = (u_dut.xnco_exact === 1'b1);
  xm_known[slot] = !$isunknown({u_dut.cpll_phase, u_dut.xnco_phase, u_dut.xnco_rem});
  xm_ack[slot] = (u_dut.xnco_cfg_ack === 1'b1);
  xm_applied[slot] = (u_dut.cpll_apply === 1'b1);
  if (xm_watch) begin
    if (u_dut.cpll_freq_new === 1'b1) xm_words.push_back(longint'(cycle));
    if (psel === 1'b1 && penable === 1'b1 && pwrite === 1'b1 && paddr == RBX_SYS_COMMIT &&
        pwdata[RBX_GRP_XNCO] === 1'b1)
      xm_access.push_back(longint'(cycle));
  end
end

// The DAC monitor updates between edges too, so its phase is taken on the edge that ends the clock.
always @(posedge clk) xm_dac[int'(cycle % XM_RING)] = u_dac.phase_cycles;

function automatic int xm_slot(input longint clock);
  return int'(clock % XM_RING);
endfunction

// committed state, as the testbench wrote it
int xm_m = 240;
int xm_n = 221;
bit xm_coherent = 1'b1;

// one commit: the words it changes and whether the divider reruns
typedef struct {
  int m;
  int n;
  bit coherent;
} xm_op_t;

// Takes of the commits that leave coherent mode on with a new ratio or enter it, for the model of
// the apply hold. Whether a commit into non-coherent mode holds an apply is left open by the
// specification, and taking it as no hold gives the later deadline.
longint xm_rerun[$];
longint xm_takes[$];
longint xm_left[$];

// group statistics
int xm_groups = 0;
int xm_capped = 0;
int xm_no_word = 0;
int xm_dac_checked = 0;
bit xm_gap_seen[XM_MAX_GAP+1];
bit xm_distance_seen[XM_DUMP];
int xm_fail_groups = 0;
int xm_refused = 0;

// ---------------------------------------------------------------------
// commits at chosen clocks

// An apply at this clock, of a word seen or of one the loop will make a dump after the last. A
// held apply may go one clock after the model's, when the result is ready 25 clocks after the
// take instead of 24, so either clock counts.
function automatic bit xm_apply_near(input longint w, input longint clock);
  longint a0;
  longint a1;
  a0 = xm_apply_of(w, 1'b0);
  a1 = xm_apply_of(w, 1'b1);
  if (a0 == clock || a1 == clock) return 1'b1;
  if (a0 > w + XM_APPLY && a0 + 1 == clock) return 1'b1;
  if (a1 > w + XM_APPLY && a1 + 1 == clock) return 1'b1;
  return 1'b0;
endfunction

function automatic bit xm_apply_at(input longint clock);
  longint w;
  if (xm_words.size() == 0) return 1'b0;
  for (int k = xm_words.size() - 1; k >= 0 && xm_words[k] + XM_APPLY + XM_HOLD_MAX >= clock; k--)
  if (xm_apply_near(xm_words[k], clock)) return 1'b1;
  w = xm_words[xm_words.size()-1];
  if (w + 2 * XM_DUMP < longint'(cycle)) return 1'b0;
  w = w + XM_DUMP;
  while (w + XM_APPLY <= clock) begin
    if (xm_apply_near(w, clock)) return 1'b1;
    w = w + XM_DUMP;
  end
  return 1'b0;
endfunction

// shadow words of one commit after the state m, n, coherent
function automatic int xm_shadow_count(input xm_op_t op, input int m, input int n,
                                       input bit coherent);
  return int'(op.m != m) + int'(op.n != n) + int'(op.coherent != coherent);
endfunction

// One burst of back-to-back writes on the bus: for each commit its shadow words, then COMMIT.
// The first COMMIT has its access phase at clock `access_at`, or as soon as the bus allows, and
// each further one gaps[k] clocks after the one before. A write posted between the edges of clock
// c has its access phase in c + 2, and each write takes two clocks, so the closest commits are
// four clocks apart with one shadow word and six with two. Shadow words are refused while the
// commit before is pending, which is the clock after its access, and one more when that clock is
// an apply, so we leave an idle clock there. Returns 0 if the bus refused a word all the same.
task automatic xm_issue_burst(input xm_op_t ops[$], input longint access_at, input int gaps[$],
                              output bit done);
  logic [12:0] addrs[$];
  logic [31:0] words[$];
  int idles[$];
  int first_words;
  int planned;
  int m;
  int n;
  bit coherent;
  bit rerun;
  longint post;
  longint access;
  bit err;
  first_words = xm_shadow_count(ops[0], xm_m, xm_n, xm_coherent);
  post = access_at - 2 - 2 * longint'(first_words);
  @(negedge clk);
  while (longint'(cycle) < post) @(negedge clk);

  // the writes, with the takes planned into the hold model for now
  access = longint'(cycle) + 2 + 2 * longint'(first_words);
  planned = 0;
  rerun = 1'b0;
  m = xm_m;
  n = xm_n;
  coherent = xm_coherent;
  foreach (ops[j]) begin
    int count;
    int idle;
    count = xm_shadow_count(ops[j], m, n, coherent);
    idle  = 0;
    if (j > 0) begin
      longint take;
      take = access + 1;
      if (xm_apply_at(take)) take++;
      if (rerun) begin
        xm_rerun.push_back(take);
        planned++;
      end
      idle = gaps[j-1] - 2 * (count + 1);
      if (idle < 0) idle = 0;
      if (idle == 0 && take > access + 1) idle = 1;
      access += idle + 2 * (count + 1);
    end
    if (ops[j].m != m) begin
      addrs.push_back(u_ref.cfg_addr(RBX_BLK_XNCO, RBX_XNCO_W_M));
      words.push_back(32'(ops[j].m));
    end
    if (ops[j].n != n) begin
      addrs.push_back(u_ref.cfg_addr(RBX_BLK_XNCO, RBX_XNCO_W_N));
      words.push_back(32'(ops[j].n));
    end
    if (ops[j].coherent != coherent) begin
      addrs.push_back(u_ref.cfg_addr(RBX_BLK_XNCO, RBX_XNCO_W_CTRL));
      words.push_back((32'd1 << RBX_XNCO_CTRL_EN) |
                      (32'(ops[j].coherent) << RBX_XNCO_CTRL_COHERENT));
    end
    addrs.push_back(RBX_SYS_COMMIT);
    words.push_back(32'd1 << RBX_GRP_XNCO);
    idles.push_back(idle);
    for (int k = 0; k < count; k++) idles.push_back(0);
    rerun = ops[j].coherent && (ops[j].m != m || ops[j].n != n || !coherent);
    m = ops[j].m;
    n = ops[j].n;
    coherent = ops[j].coherent;
  end
  repeat (planned) void'(xm_rerun.pop_back());

  u_apb.write_burst(addrs, words, idles, err);
  u_ref.commits_taken(1 << RBX_GRP_XNCO);

  // Each commit is taken in the clock after its access, or in the clock after an apply that the
  // unit defers it past. The takes are observed, and a burst with a refused word is dropped.
  foreach (ops[j]) begin
    longint access;
    longint take;
    access = xm_access[xm_access.size()-ops.size()+j];
    if (!err) xm_observe_take(access, ops[j], take);
    else begin
      take = access + 1;
      if (xm_apply_at(take)) take++;
    end
    xm_takes.push_back(take);
    if (!ops[j].coherent) xm_left.push_back(take);
    if (ops[j].coherent && (ops[j].m != xm_m || ops[j].n != xm_n || !xm_coherent))
      xm_rerun.push_back(take);
    xm_m = ops[j].m;
    xm_n = ops[j].n;
    xm_coherent = ops[j].coherent;
  end
  done = !err;
  if (!err) return;

  // A shadow word is refused only while the commit before it is pending, that is up to the clock
  // that takes it, and the group is then dropped. The state is written in full and committed again.
  begin
    longint leg_access;
    longint before_access;
    longint before_take;
    int commit_index;
    bit first;
    first = 1'b1;
    commit_index = 0;
    leg_access = xm_access[xm_access.size()-ops.size()] - 2 * longint'(first_words);
    foreach (u_apb.burst_err[k]) begin
      if (k > 0) leg_access += 2 + idles[k];
      if (addrs[k] == RBX_SYS_COMMIT) begin
        before_access = leg_access;
        before_take = xm_takes[xm_takes.size()-ops.size()+commit_index];
        commit_index++;
      end else if (u_apb.burst_err[k] && first) begin
        first = 1'b0;
        if (commit_index > 0) xm_observe_take(before_access, ops[commit_index-1], before_take);
        if (commit_index == 0 || leg_access > before_take) begin
          foreach (ops[j])
          $display("  commit %0d of the burst: access at clock %0d, taken at %0d", j + 1,
                   xm_access[xm_access.size()-ops.size()+j], xm_takes[xm_takes.size()-ops.size()+j]);
          foreach (u_apb.burst_err[w])
          $display("  write %0d: 0x%03h 0x%08h after %0d idle clocks, PSLVERR %0d", w, addrs[w],
                   words[w], idles[w], u_apb.burst_err[w]);
          for (int v = xm_words.size() - 1; v >= 0 && v >= xm_words.size() - 3; v--)
          $display("  word at clock %0d, apply due at %0d", xm_words[v], xm_words[v] + XM_APPLY);
          fail($sformatf(
               "shadow word 0x%03h refused at clock %0d, after the commit before was taken at %0d",
               addrs[k], leg_access, before_take));
        end
      end
    end
    xm_refused++;
    xnco_write(1'b1, xm_coherent, xm_m, xm_n, XM_NONCOHERENT_HZ);
    commit(1 << RBX_GRP_XNCO, 100);
    wait_clocks(200);
  end
endtask

// The clock that takes the commit requested at clock `access`, from the unit's acknowledge. It is
// the clock after the access, or the clock after an apply where the unit deferred the commit (rows
// T6 and T7 of the turnaround table), and the active M and N show the commit's a clock later.
task automatic xm_observe_take(input longint access, input xm_op_t op, output longint take);
  take = -1;
  for (longint t = access + 1; t <= access + 100 && take < 0; t++) begin
    while (longint'(cycle) <= t + 2) @(negedge clk);
    if (xm_ack[xm_slot(t)]) take = t;
  end
  if (take < 0) fail($sformatf("commit requested at clock %0d not taken 100 clocks later", access));
  check(take == access + 1 || xm_applied[xm_slot(take-1)], $sformatf(
        "commit requested at clock %0d taken at %0d, neither the next clock nor after an apply",
        access, take));
  check(xm_mn[xm_slot(take+1)] == {RBX_MN_W'(op.m), RBX_MN_W'(op.n)}, $sformatf(
        "M/N %0d/%0d requested at clock %0d not in force after its take at %0d", op.m, op.n,
        access, take));
endtask

task automatic xm_issue(input xm_op_t op, input longint access_at);
  xm_op_t ops[$];
  int gaps[$];
  bit done;
  ops.push_back(op);
  xm_issue_burst(ops, access_at, gaps, done);
  if (!done) fail("XNCO shadow word refused with no commit pending");
endtask

// ---------------------------------------------------------------------
// model of the apply timing

// The apply of the word issued at clock w is due 48 clocks later. It waits while the divider runs
// on a rerun taken less than 24 clocks before, and for 32 clocks at most. With `cancel` a later
// commit out of coherent mode ends the wait, which the specification leaves open.
function automatic longint xm_apply_of(input longint w, input bit cancel);
  longint due;
  longint t;
  bit busy;
  due = w + XM_APPLY;
  t   = due;
  forever begin
    busy = 1'b0;
    for (int k = xm_rerun.size() - 1; k >= 0 && xm_rerun[k] + XM_READY > t; k--)
    if (xm_rerun[k] < t && !(cancel && xm_left_between(xm_rerun[k], t))) busy = 1'b1;
    if (!busy || t >= due + XM_HOLD_MAX) break;
    t++;
  end
  return t;
endfunction

// a commit out of coherent mode taken after clock `after` and up to `limit`
function automatic bit xm_left_between(input longint after, input longint limit);
  for (int k = xm_left.size() - 1; k >= 0 && xm_left[k] > after; k--)
  if (xm_left[k] <= limit) return 1'b1;
  return 1'b0;
endfunction

// With this set, EXACT is required from an apply that its 32-clock limit released before the
// result was ready, as for every first apply. A unit may instead leave such a commit pending until
// the clock after that apply, and then EXACT is required 26 clocks after the take, also when a new
// word comes in between.
bit xm_strict_limit = 1'b0;

// Clock by which EXACT must be set after the take at clock `take`, per the specification: the
// apply of the word waiting for it, held until the result is ready, or 26 clocks after the take
// with no word. When the held apply reaches its 32-clock limit before the result is ready, the
// specification lets that apply clear EXACT, and the result then loads as with no word waiting.
function automatic longint xm_deadline_for(input longint take, input bit cancel, input int margin,
                                           output int rule, output int distance);
  longint waiting;
  longint apply;
  longint next;
  waiting = -1;
  distance = -1;
  for (int k = xm_words.size() - 1; k >= 0 && xm_words[k] + XM_APPLY + XM_HOLD_MAX >= take; k--)
  if (waiting < 0 && xm_words[k] <= take && xm_apply_of(xm_words[k], cancel) >= take + margin)
    waiting = xm_words[k];
  if (waiting >= 0) begin
    apply = xm_apply_of(waiting, cancel);
    distance = int'(waiting + XM_APPLY - take);
    if (apply >= take + XM_READY || apply < waiting + XM_APPLY + XM_HOLD_MAX) begin
      rule = 0;
      return apply + XM_SLACK;
    end
    rule = 1;
    if (xm_strict_limit) return apply + XM_SLACK;
  end else rule = 2;
  if (xm_strict_limit) return take + XM_NO_WORD + XM_SLACK;
  next = -1;
  for (int k = xm_words.size() - 1; k >= 0 && xm_words[k] > take; k--)
  if (xm_words[k] <= take + XM_NO_WORD) next = xm_words[k];
  if (next >= 0) return xm_apply_of(next, cancel) + XM_SLACK;
  return take + XM_NO_WORD + XM_SLACK;
endfunction

// The later of the readings: a commit out of coherent mode that meets a held apply may end the
// hold or not, and a held apply within a clock of the take may have gone before it.
function automatic longint xm_deadline(input longint take, output int rule, output int distance);
  longint latest;
  latest = -1;
  for (int reading = 0; reading < 4; reading++) begin
    longint d;
    int r;
    int spacing;
    d = xm_deadline_for(take, reading[0], reading[1] ? 2 : 0, r, spacing);
    if (d > latest) begin
      latest = d;
      rule = r;
      distance = spacing;
    end
  end
  return latest;
endfunction

// ---------------------------------------------------------------------
// checks after the last commit of a group

// Downlink NCO of the specification: every clock the uplink step F is split as M F = N q + r
// (floor division) and the phase advances by q plus the carry of the remainder accumulator.
task automatic xm_model_step(input logic [RBX_NCO_W-1:0] up_now,
                             input logic [RBX_NCO_W-1:0] up_before, input int m, input int n,
                             inout logic [RBX_NCO_W-1:0] phase, inout int remainder);
  logic [RBX_NCO_W-1:0] step;
  longint q;
  int r;
  int s;
  step = up_now - up_before;
  u_ref.turnaround_split(u_ref.sign_extend_fcw(step), m, n, q, r);
  s = remainder + r;
  phase = phase + q[RBX_NCO_W-1:0];
  if (s >= n) begin
    s = s - n;
    phase = phase + 1'b1;
  end
  remainder = s;
endtask

task automatic xm_check_group(input string label, input bit use_dac);
  longint take;
  longint deadline;
  longint last;
  longint low;
  longint rise;
  int rule;
  int distance;
  int errors_before;
  errors_before = soft_errors;
  take = xm_takes[xm_takes.size()-1];
  deadline = xm_deadline(take, rule, distance);
  last = deadline + XM_WINDOW;
  while (longint'(cycle) < last + 2) @(negedge clk);
  // words issued while we waited can move the deadline
  deadline = xm_deadline(take, rule, distance);
  last = deadline + XM_WINDOW;
  while (longint'(cycle) < last + 2) @(negedge clk);

  if (xm_strict_limit)
    check(take - xm_access[xm_access.size()-1] <= XM_HOLD_MAX + 2, $sformatf(
          "%s: commit requested at clock %0d taken at %0d", label, xm_access[xm_access.size()-1],
          take));
  xm_groups++;
  if (rule == 1) xm_capped++;
  if (rule == 2) xm_no_word++;
  if (distance >= 0 && distance < XM_DUMP) xm_distance_seen[distance] = 1'b1;

  // EXACT falls on the commit, then rises by the deadline and stays
  low = -1;
  for (longint t = take; t <= take + 3; t++) if (low < 0 && !xm_exact[xm_slot(t)]) low = t;
  check(low >= 0, $sformatf("%s: EXACT cleared by the commit taken at clock %0d", label, take));
  rise = -1;
  for (longint t = last; t > take && xm_exact[xm_slot(t)]; t--) rise = t;
  check(rise >= 0 && rise <= deadline, $sformatf(
        "%s: last commit taken at clock %0d (%0d clocks before the apply, rule %0d): EXACT from clock %0d to %0d, from %0d expected",
        label, take, distance, rule, rise, last, deadline));

  if (rise >= 0) begin
    logic [RBX_NCO_W-1:0] phase;
    int remainder;
    longint bad;
    // M and N in force are the committed ones
    check(xm_mn[xm_slot(rise)] == {RBX_MN_W'(xm_m), RBX_MN_W'(xm_n)}, $sformatf(
          "%s: M/N %0d/%0d in force, %0d/%0d committed", label,
          xm_mn[xm_slot(rise)][2*RBX_MN_W-1:RBX_MN_W], xm_mn[xm_slot(rise)][RBX_MN_W-1:0], xm_m,
          xm_n));

    // the downlink follows the model from the rise
    bad = -1;
    phase = xm_dn[xm_slot(rise)];
    remainder = int'(xm_rem[xm_slot(rise)]);
    for (longint t = rise + 1; t <= last; t++) begin
      if (bad < 0) begin
        xm_model_step(xm_up[xm_slot(t)], xm_up[xm_slot(t-1)], xm_m, xm_n, phase, remainder);
        if (!xm_known[xm_slot(t)] || phase != xm_dn[xm_slot(t)] ||
            remainder != int'(xm_rem[xm_slot(t)])) begin
          bad = t;
          check(1'b0, $sformatf(
                "%s: clock %0d, %0d after EXACT rose: downlink phase %010h remainder %0d, model %010h %0d (M/N %0d/%0d)",
                label, t, t - rise, xm_dn[xm_slot(t)], xm_rem[xm_slot(t)], phase, remainder,
                xm_m, xm_n));
        end
      end
    end

    // DAC phase against M/N times the uplink NCO phase, which the pipeline only offsets
    if (use_dac) begin
      real rho;
      real low_res;
      real high_res;
      real e;
      real up_cycles;
      rho = $itor(xm_m) / $itor(xm_n);
      low_res = 1.0e9;
      high_res = -1.0e9;
      up_cycles = 0.0;
      for (longint t = rise + XM_DAC_SKIP; t <= last; t++) begin
        up_cycles += $itor(u_ref.sign_extend_fcw(xm_up[xm_slot(t)] - xm_up[xm_slot(t-1)])) /
            (2.0 ** RBX_NCO_W);
        e = xm_dac[xm_slot(t)] - rho * up_cycles;
        if (e < low_res) low_res = e;
        if (e > high_res) high_res = e;
      end
      xm_dac_checked++;
      check(high_res - low_res <= XM_DAC_SPREAD, $sformatf(
            "%s: DAC phase against %0d/%0d times the uplink spreads %.4f cycles", label, xm_m,
            xm_n, high_res - low_res));
    end
  end
  // the same from the status word
  begin
    logic [31:0] state;
    stat_read(RBX_BLK_XNCO, RBX_XNCO_S_STATE, state);
    check(state[RBX_XNCO_STATE_EXACT] && state[RBX_XNCO_STATE_COHERENT] &&
              state[RBX_XNCO_STATE_EN], $sformatf("%s: XNCO STATE 0x%08h", label, state));
  end
  if (soft_errors != errors_before) xm_fail_groups++;
  if (verbose)
    $display("  %s: take %0d, distance %0d, rule %0d, deadline +%0d, EXACT +%0d", label, take,
             distance, rule, deadline - take, rise - take);
endtask

// ---------------------------------------------------------------------
// groups

// the next M or N from the lists that differs from the one in force
function automatic int xm_next_m(input int step, input int now);
  int v;
  v = XM_M_LIST[step%4];
  if (v == now) v = XM_M_LIST[(step+1)%4];
  return v;
endfunction

function automatic int xm_next_n(input int step, input int now);
  int v;
  v = XM_N_LIST[step%4];
  if (v == now) v = XM_N_LIST[(step+1)%4];
  return v;
endfunction

// kinds of group
localparam int XM_KIND_MN = 0;  // every commit changes M or N
localparam int XM_KIND_MODE = 1;  // every commit toggles the mode, the last into coherent
localparam int XM_KIND_BOTH = 2;  // every commit toggles the mode and changes M or N

function automatic string xm_kind_name(input int kind);
  case (kind)
    XM_KIND_MN: return "M/N";
    XM_KIND_MODE: return "mode";
    default: return "M/N and mode";
  endcase
endfunction

// Commits of one kind with the given gaps between their takes. The first is taken `distance`
// clocks before an apply when the loop makes words, and the last leaves coherent mode on.
task automatic xm_group(input int kind, input int count, input int gaps[2], input int distance,
                        input int step, input bit use_dac);
  xm_op_t op;
  longint first;
  longint start;
  bit coherent_start;
  string label;
  coherent_start = (kind == XM_KIND_MN) || (count % 2 == 0);

  // start state, settled
  if (xm_coherent != coherent_start) begin
    op.m = xm_m;
    op.n = xm_n;
    op.coherent = coherent_start;
    xm_issue(op, 0);
    wait_clocks(200);
  end

  // the first take `distance` clocks before an apply
  start = longint'(cycle);
  do @(negedge clk); while (u_dut.cpll_freq_new !== 1'b1 && longint'(cycle) - start < 4 * XM_DUMP);
  if (u_dut.cpll_freq_new === 1'b1) begin
    first = longint'(cycle) + XM_APPLY - distance - 1;
    while (first < longint'(cycle) + 12) first += XM_DUMP;
  end else first = longint'(cycle) + 12;

  label = $sformatf("%s %0d commits, gaps %0d %0d, first %0d before the apply", xm_kind_name(kind
                    ), count, gaps[0], count > 2 ? gaps[1] : 0, distance);
  begin
    xm_op_t ops[$];
    int gap_list[$];
    int m;
    int n;
    bit coherent;
    int issued;
    bit done;
    m = xm_m;
    n = xm_n;
    coherent = xm_coherent;
    for (int k = 0; k < count; k++) begin
      op.m = m;
      op.n = n;
      op.coherent = coherent;
      if (kind != XM_KIND_MODE) begin
        if ((step + k) % 2 == 0) op.m = xm_next_m(step + k, m);
        else op.n = xm_next_n(step + k, n);
      end
      if (kind != XM_KIND_MN) op.coherent = !coherent;
      ops.push_back(op);
      if (k > 0) gap_list.push_back(gaps[k-1]);
      m = op.m;
      n = op.n;
      coherent = op.coherent;
    end
    issued = xm_access.size();
    xm_issue_burst(ops, first, gap_list, done);
    if (!done) return;

    // one clock more where the commit before may be taken on an apply clock
    for (int k = 1; k < count; k++) begin
      int seen;
      seen = int'(xm_access[issued+k] - xm_access[issued+k-1]);
      check(seen == gaps[k-1] || seen == gaps[k-1] + 1, $sformatf(
            "%s: commit %0d requested %0d clocks after the one before", label, k + 1, seen));
      if (seen <= XM_MAX_GAP) xm_gap_seen[seen] = 1'b1;
    end
  end
  xm_check_group(label, use_dac);
endtask

// Pairs and triples of every kind. The first commit of a group walks over every distance to the
// apply, and the gaps over 4 (6 with two shadow words) to 30 clocks. `full` runs every gap at
// every distance.
task automatic xm_sweep(input bit with_words, input bit full, input bit use_dac);
  int gaps[2];
  int step;
  int distances;
  step = 0;
  distances = with_words ? XM_DUMP : 1;
  for (int kind = 0; kind < 3; kind++) begin
    int min_gap;
    min_gap = (kind == XM_KIND_BOTH) ? XM_MIN_GAP_TWO : XM_MIN_GAP_ONE;
    for (int count = 2; count <= 3; count++) begin
      for (int d = 0; d < distances; d++) begin
        int span;
        span = XM_MAX_GAP - min_gap + 1;
        if (full) begin
          for (int g = min_gap; g <= XM_MAX_GAP; g++) begin
            gaps[0] = g;
            gaps[1] = min_gap + (g * 7 + d) % span;
            xm_group(kind, count, gaps, d, step++, use_dac);
          end
        end else begin
          // with no words, every gap once; with words, each distance with two gaps
          if (!with_words) begin
            for (int g = min_gap; g <= XM_MAX_GAP; g++) begin
              gaps[0] = g;
              gaps[1] = min_gap + (g * 11) % span;
              xm_group(kind, count, gaps, 0, step++, use_dac);
            end
          end else begin
            gaps[0] = min_gap + (d * 5) % span;
            gaps[1] = min_gap + (d * 3 + 7) % span;
            xm_group(kind, count, gaps, d, step++, use_dac);
            if (d < 32) begin
              gaps[0] = min_gap + (d * 5 + 11) % span;
              gaps[1] = min_gap + (d * 13 + 2) % span;
              xm_group(kind, count, gaps, d, step++, use_dac);
            end
          end
        end
      end
    end
  end
endtask

task automatic xm_summary(input bit with_words, input int min_groups);
  $display("%0d groups, %0d with the held apply at its 32-clock limit, %0d with no word waiting, %0d DAC checks, %0d groups failed, %0d dropped for a refused word",
           xm_groups, xm_capped, xm_no_word, xm_dac_checked, xm_fail_groups, xm_refused);
  check(xm_groups >= min_groups, $sformatf("%0d groups checked", xm_groups));
  check(xm_refused * 20 <= xm_groups, $sformatf("%0d groups dropped for a refused word",
                                                xm_refused));
  for (int g = XM_MIN_GAP_ONE; g <= XM_MAX_GAP; g++)
  check(xm_gap_seen[g], $sformatf("commits %0d clocks apart made", g));
  if (with_words)
    for (int d = 1; d < XM_APPLY; d++)
    check(xm_distance_seen[d], $sformatf("last commit taken %0d clocks before an apply", d));
endtask

task automatic xm_setup_downlink();
  xm_m = 240;
  xm_n = 221;
  xm_coherent = 1'b1;
  xnco_write(1'b1, 1'b1, xm_m, xm_n, XM_NONCOHERENT_HZ);
  dlmod_write(1'b1, 0.9, 0.0, 1'b0, 2000.0, 0.0, 0.0);
endtask

task automatic xm_start_track(input real offset_hz, input real rate_hz_s);
  cpll_setup_t setup;
  longint unsigned clocks;
  start_up();
  uplink_carrier(0.5, offset_hz, rate_hz_s, 80.0);
  ddc_enable();
  setup = cpll_default(offset_hz + 100.0);
  setup.track_bl_hz = 1000.0;
  setup.track_d = 3;
  cpll_write(setup);
  xm_setup_downlink();
  commit((1 << RBX_GRP_DDC) | (1 << RBX_GRP_CPLL) | (1 << RBX_GRP_XNCO) | (1 << RBX_GRP_DLMOD),
         2000);
  wait_lock(900_000, clocks);
  $display("carrier lock after %0d clocks", clocks);
  wait_clocks(10_000);
endtask

// ---------------------------------------------------------------------
// tests

task automatic test_xnco_pairs_track(input bit full);
  longint unsigned checks_before;
  set_watchdog(full ? 40_000_000 : 3_000_000);
  xm_start_track(XM_OFFSET_HZ, 0.0);
  checks_before = u_dut.u_turnaround_chk.check_count;
  xm_watch = 1'b1;
  xm_sweep(1'b1, full, 1'b1);
  xm_watch = 1'b0;
  xm_summary(1'b1, full ? 3000 : 500);
  check(carrier_locked(), "carrier lock held");
  check(u_dut.u_turnaround_chk.check_count - checks_before > 64'd100_000, $sformatf(
        "%0d clocks checked by the turnaround checker", u_dut.u_turnaround_chk.check_count -
        checks_before));
endtask

task automatic test_xnco_pairs_held(input bit full);
  cpll_setup_t setup;
  longint unsigned checks_before;
  int words;
  longint start;
  set_watchdog(full ? 40_000_000 : 3_000_000);
  start_up();

  // a loop of zero gains with no uplink, so the word stays at the preset
  ddc_enable();
  setup = cpll_default(XM_OFFSET_HZ);
  setup.track_d = 3;
  cpll_write(setup);
  for (int w = RBX_CPLL_W_WIDE_K1; w <= RBX_CPLL_W_TRACK_K3; w++) cfg_write(RBX_BLK_CPLL, w, 32'd0);
  xm_setup_downlink();
  commit((1 << RBX_GRP_DDC) | (1 << RBX_GRP_CPLL) | (1 << RBX_GRP_XNCO) | (1 << RBX_GRP_DLMOD),
         2000);
  wait_clocks(4_000);
  checks_before = u_dut.u_turnaround_chk.check_count;
  xm_watch = 1'b1;
  start = longint'(cycle);
  xm_sweep(1'b1, full, 1'b1);
  words = 0;
  foreach (xm_words[w]) if (xm_words[w] >= start) words++;
  check(words > 100, $sformatf("%0d carrier words of the zero-gain loop", words));
  check(u_ref.sign_extend_fcw(u_dut.cpll_freq) == u_ref.hz_to_fcw(XM_OFFSET_HZ), $sformatf(
        "carrier word %0d, preset %0d", u_ref.sign_extend_fcw(u_dut.cpll_freq), u_ref.hz_to_fcw(
        XM_OFFSET_HZ)));

  // loop disabled: its word returns to zero once and no new word follows
  cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_CTRL, 32'd0);
  commit(1 << RBX_GRP_CPLL, 100);
  wait_clocks(1_000);
  start = longint'(cycle);
  xm_sweep(1'b0, full, 1'b0);
  words = 0;
  foreach (xm_words[w]) if (xm_words[w] >= start) words++;
  check(words == 0, $sformatf("%0d carrier words with the loop disabled", words));
  xm_watch = 1'b0;
  xm_summary(1'b1, full ? 3000 : 500);
  check(u_dut.u_turnaround_chk.check_count - checks_before > 64'd100_000, $sformatf(
        "%0d clocks checked by the turnaround checker", u_dut.u_turnaround_chk.check_count -
        checks_before));
endtask

// Bursts of one to three commits with random ratios over the whole range, random modes, random
// gaps and random places against the apply, each burst followed by a check of the downlink.
// One burst of one to three commits with random M and N, modes and gaps, the last into or in
// coherent mode, at a random place against the next word, then its check. Returns the commits
// made, zero when the burst was dropped.
task automatic xm_random_burst(input int index, input real uplink_hz, output int made);
  int count;
  longint at;
  longint start;
  string label;
  real downlink_hz;
  xm_op_t ops[$];
  int gaps[$];
  int m;
  int n;
  bit coherent;
  bit done;
  count = $urandom_range(1, 3);
  made  = 0;
  start = longint'(cycle);
  do @(negedge clk); while (u_dut.cpll_freq_new !== 1'b1 && longint'(cycle) - start < 4 * XM_DUMP);
  at = longint'(cycle) + 12 + $urandom_range(0, XM_DUMP - 1);

  label = $sformatf("burst %0d of %0d commits", index, count);
  m = xm_m;
  n = xm_n;
  coherent = xm_coherent;
  for (int k = 0; k < count; k++) begin
    xm_op_t op;
    int choice;
    op.m = m;
    op.n = n;
    op.coherent = coherent;
    choice = $urandom_range(0, 3);
    if (choice == 0 || choice == 2) op.m = $urandom_range(1, 4095);
    if (choice == 1 || choice == 2) op.n = $urandom_range(1, 4095);
    if (choice == 3) op.coherent = !coherent;
    if (k == count - 1) op.coherent = 1'b1;
    if (op.m == m && op.n == n && op.coherent == coherent) op.m = (m % 4095) + 1;
    label = {label, $sformatf(" %0d/%0d%s", op.m, op.n, op.coherent ? "" : " nc")};
    ops.push_back(op);
    if (k > 0) gaps.push_back($urandom_range(4, 40));
    m = op.m;
    n = op.n;
    coherent = op.coherent;
  end
  xm_issue_burst(ops, at, gaps, done);
  if (!done) return;
  made = count;
  downlink_hz = uplink_hz * $itor(xm_m) / $itor(xm_n);
  xm_check_group(label, downlink_hz > -1.0e6 && downlink_hz < 1.0e6);
endtask

task automatic test_xnco_random(input int commits);
  longint unsigned checks_before;
  int made;
  int bursts;
  set_watchdog(longint'(commits) * 900 + 2_000_000);
  xm_start_track(-120.0e3, 8.0e3);
  checks_before = u_dut.u_turnaround_chk.check_count;
  xm_watch = 1'b1;
  made = 0;
  bursts = 0;
  while (made < commits) begin
    int count;
    xm_random_burst(bursts, -120.0e3, count);
    made += count;
    bursts++;
  end
  xm_watch = 1'b0;
  $display("%0d commits in %0d bursts, %0d with the held apply at its 32-clock limit, %0d with no word waiting, %0d DAC checks, %0d bursts failed, %0d dropped for a refused word",
           made, bursts, xm_capped, xm_no_word, xm_dac_checked, xm_fail_groups, xm_refused);
  check(xm_refused * 20 <= bursts, $sformatf("%0d bursts dropped for a refused word", xm_refused));
  check(carrier_locked(), "carrier lock held");
  check(u_dut.u_turnaround_chk.check_count - checks_before > 64'd50_000, $sformatf(
        "%0d clocks checked by the turnaround checker", u_dut.u_turnaround_chk.check_count -
        checks_before));
endtask

// A carrier word for the loop of zero gains: the extremes, zero, -1, small words and any
function automatic longint xm_random_word();
  longint word;
  case ($urandom_range(0, 7))
    0: word = (longint'(1) <<< (RBX_NCO_W - 1)) - 1;
    1: word = -(longint'(1) <<< (RBX_NCO_W - 1));
    2: word = 0;
    3: word = -1;
    4: word = longint'($urandom_range(1, 1000)) * (($urandom_range(0, 1) == 0) ? 1 : -1);
    default: begin
      word = {$urandom(), $urandom()};
      word = word <<< (64 - RBX_NCO_W) >>> (64 - RBX_NCO_W);
    end
  endcase
  return word;
endfunction

// Random bursts on carrier words over the whole 40-bit range. The loop of zero gains sees no
// signal and holds its word at the preset, which every restart of the loop loads.
task automatic test_xnco_random_words(input int bursts);
  cpll_setup_t setup;
  int made;
  set_watchdog(longint'(bursts) * 2500 + 100_000);
  start_up();
  ddc_enable();
  setup = cpll_default(XM_OFFSET_HZ);
  setup.track_d = 3;
  cpll_write(setup);
  for (int w = RBX_CPLL_W_WIDE_K1; w <= RBX_CPLL_W_TRACK_K3; w++) cfg_write(RBX_BLK_CPLL, w, 32'd0);
  xm_setup_downlink();
  commit((1 << RBX_GRP_DDC) | (1 << RBX_GRP_CPLL) | (1 << RBX_GRP_XNCO) | (1 << RBX_GRP_DLMOD),
         2000);
  wait_clocks(4_000);
  xm_watch = 1'b1;
  made = 0;
  for (int b = 0; b < bursts; b++) begin
    longint word;
    int count;
    word = xm_random_word();
    cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_CTRL, 32'd0);
    commit(1 << RBX_GRP_CPLL, 200);
    cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_PRESET_LO, word[31:0]);
    cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_PRESET_HI, 32'(word[39:32]));
    cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_CTRL,
              (32'd1 << RBX_CPLL_CTRL_EN) | (32'd1 << RBX_CPLL_CTRL_PRESET_EN));
    commit(1 << RBX_GRP_CPLL, 200);
    wait_clocks(3 * XM_DUMP);
    check(u_ref.sign_extend_fcw(u_dut.cpll_freq) == word, $sformatf(
          "carrier word %0d, preset %0d", u_ref.sign_extend_fcw(u_dut.cpll_freq), word));
    xm_random_burst(b, u_ref.fcw_to_hz(word), count);
    made += count;
  end
  xm_watch = 1'b0;
  $display("%0d commits in %0d bursts, %0d with the held apply at its 32-clock limit, %0d with no word waiting, %0d DAC checks, %0d bursts failed, %0d dropped for a refused word",
           made, bursts, xm_capped, xm_no_word, xm_dac_checked, xm_fail_groups, xm_refused);
  check(xm_refused * 20 <= bursts, $sformatf("%0d bursts dropped for a refused word", xm_refused));
endtask

// M/N pairs whose first commit holds an apply and whose second finds it still held but needs the
// result later than the 32-clock limit of the hold. The first is taken d clocks before the apply
// is due and releases it d + 24 clocks later, so the second comes d + 10 to 23 clocks after it.
// The second must be exact from that apply, or be deferred past it and be exact 26 clocks after.
task automatic test_xnco_apply_limit();
  int gaps[2];
  int step;
  set_watchdog(1_500_000);
  xm_start_track(XM_OFFSET_HZ, 0.0);
  xm_watch = 1'b1;
  xm_strict_limit = 1'b1;
  step = 0;
  for (int d = 1; d <= 13; d++) begin
    for (int g = d + 10; g <= 23; g++) begin
      gaps[0] = g;
      gaps[1] = 0;
      xm_group(XM_KIND_MN, 2, gaps, d, step++, 1'b1);
    end
  end
  xm_watch = 1'b0;
  $display("%0d groups, %0d with the held apply at its 32-clock limit, %0d groups failed", xm_groups,
           xm_capped, xm_fail_groups);
  check(xm_groups == 91, $sformatf("%0d groups checked", xm_groups));
endtask
