// review_xnco_sweep: M/N commits and commits into coherent mode at every distance to the next
// apply, with the carrier loop locked and making a word every 64 clocks (about 0.6e6 clocks).
// review_xnco_held: M/N commits with a constant carrier word (a loop of zero gains) and with no
// new word at all (the loop disabled), about 0.3e6 clocks.

localparam int XC_RING = 4096;
localparam int XC_DUMP_CLOCKS = 64;
localparam int XC_APPLY_CLOCKS = 48;
localparam real XC_OFFSET_HZ = 150.0e3;
localparam real XC_NONCOHERENT_OFFSET_HZ = 30.0e3;

// The first apply after a commit may be held by up to 32 clocks while the divider runs, and with no
// new word the relation holds from at most 26 clocks after the commit. EXACT may be seen up to two
// clocks after the edge that loads q and r, because the bench samples between edges.
localparam int XC_APPLY_HOLD_MAX = 32;
localparam int XC_NO_WORD_CLOCKS = 26;
localparam int XC_EXACT_SLACK = 2;
localparam int XC_NO_APPLY_CLOCKS = 128;

// The downlink must change its slope at the DAC a fixed number of clocks after EXACT rises
// (pipeline and monitor filter), so two clocks of tolerance tell a load from one a dump away.
localparam real XC_LAG_TOL = 2.0;
localparam real XC_LAG_MAX = 48.0;

// analysis windows around a commit (clock a) and the load of q and r (clock E)
localparam int XC_PRE_FIRST = 240;
localparam int XC_PRE_LAST = 121;
localparam int XC_POST_FIRST = 300;
localparam int XC_POST_LAST = 419;

real xc_dac[XC_RING];
real xc_up[XC_RING];
logic [RBX_NCO_W-1:0] xc_up_word[XC_RING];
bit xc_exact[XC_RING];
longint xc_word_clock[$];
longint xc_commit_clock[$];
bit xc_watch = 1'b0;

// Clock index as seen between edges: the loop word, the access phase of a COMMIT write, EXACT and
// both phases.
always @(negedge clk) begin
  int slot;
  slot = int'(cycle % XC_RING);
  xc_dac[slot] = u_dac.phase_cycles;
  xc_up[slot] = nco_unwrapped;
  xc_up_word[slot] = u_dut.cpll_phase;
  xc_exact[slot] = (u_dut.xnco_exact === 1'b1);
  if (xc_watch) begin
    if (u_dut.cpll_freq_new === 1'b1) xc_word_clock.push_back(longint'(cycle));
    if (psel === 1'b1 && penable === 1'b1 && pwrite === 1'b1 && paddr == RBX_SYS_COMMIT)
      xc_commit_clock.push_back(longint'(cycle));
  end
end

function automatic int xc_slot(input longint clock);
  return int'(clock % XC_RING);
endfunction

typedef struct {
  int  kind;  // 0 M/N, 1 into coherent mode
  int  distance;  // apply clock less the clock that takes the commit, -1 with no apply
  longint take;
  longint apply;
  longint moved;  // clock from which the uplink NCO runs on the new word, -1 if the word is the same
  longint rise;
  real lag;
} xc_result_t;

xc_result_t xc_results[$];

// COMMIT of the XNCO group, timed so that the NCO takes it `distance` clocks before an apply. A write
// posted between the edges of clock c has its access phase in c + 2, and the NCO takes the commit
// in the next clock, c + 3. Without loop words the write goes out at once.
task automatic xc_timed_commit(input int distance);
  longint start;
  longint target;
  bit err;
  start = longint'(cycle);
  do @(negedge clk); while (u_dut.cpll_freq_new !== 1'b1 && longint'(cycle) - start < 4 * XC_DUMP_CLOCKS);
  if (u_dut.cpll_freq_new === 1'b1) begin
    target = longint'(cycle) + XC_APPLY_CLOCKS - distance;
    while (target - 3 <= longint'(cycle) + 1) target += XC_DUMP_CLOCKS;
    while (longint'(cycle) < target - 3) @(negedge clk);
  end
  u_apb.write(RBX_SYS_COMMIT, 32'd1 << RBX_GRP_XNCO, err);
  if (err) fail("PSLVERR on the XNCO commit");
  u_ref.commits_taken(1 << RBX_GRP_XNCO);
endtask

// expected downlink phase before the change (slope `step0` per clock when not coherent) and after
function automatic real xc_before(input longint t, input longint a, input bit coherent_before,
                                  input real rho0, input real step0);
  return coherent_before ? rho0 * xc_up[xc_slot(t)] : step0 * $itor(t - a);
endfunction

// Clock at which the DAC monitor's phase leaves the old trajectory for the new one, less the clock
// of the load. Both trajectories are fitted by their offsets only, so their crossing is where the slope
// changed.
function automatic real xc_lag(input longint a, input longint load, input bit coherent_before,
                               input real rho0, input real step0, input real rho1);
  real c0;
  real c1;
  real prev;
  real now;
  c0 = 0.0;
  for (longint t = a - XC_PRE_FIRST; t <= a - XC_PRE_LAST; t++)
  c0 += xc_dac[xc_slot(t)] - xc_before(t, a, coherent_before, rho0, step0);
  c0 = c0 / $itor(XC_PRE_FIRST - XC_PRE_LAST + 1);
  c1 = 0.0;
  for (longint t = load + XC_POST_FIRST; t <= load + XC_POST_LAST; t++)
  c1 += xc_dac[xc_slot(t)] - rho1 * xc_up[xc_slot(t)];
  c1 = c1 / $itor(XC_POST_LAST - XC_POST_FIRST + 1);
  prev = c0 + xc_before(a - XC_PRE_LAST, a, coherent_before, rho0, step0) - c1 -
      rho1 * xc_up[xc_slot(a - XC_PRE_LAST)];
  for (longint t = a - XC_PRE_LAST + 1; t <= load + XC_POST_FIRST; t++) begin
    now = c0 + xc_before(t, a, coherent_before, rho0, step0) - c1 - rho1 * xc_up[xc_slot(t)];
    if ((prev < 0.0) != (now < 0.0)) return $itor(t - 1) + prev / (prev - now) - $itor(load);
    prev = now;
  end
  return 1.0e9;
endfunction

// After a commit: the first apply that follows, when EXACT rises, and the lag at the DAC.
task automatic xc_analyse(input int kind, input bit coherent_before, input real rho0,
                          input real step0, input real rho1, input bit use_dac,
                          output xc_result_t r);
  longint a;
  longint deadline;
  longint last;
  bit was_exact;
  bit fell;
  a = xc_commit_clock[xc_commit_clock.size()-1];
  last = a + 1 + XC_NO_APPLY_CLOCKS + XC_POST_LAST + 8;
  r.kind = kind;
  r.take = a + 1;
  r.apply = -1;
  r.moved = -1;
  r.rise = -1;
  r.lag = 0.0;
  while (longint'(cycle) < last) @(negedge clk);

  foreach (xc_word_clock[w]) begin
    if (r.apply < 0 && xc_word_clock[w] + XC_APPLY_CLOCKS > r.take &&
        xc_word_clock[w] + XC_APPLY_CLOCKS <= r.take + XC_NO_APPLY_CLOCKS)
      r.apply = xc_word_clock[w] + XC_APPLY_CLOCKS;
  end
  r.distance = (r.apply < 0) ? -1 : int'(r.apply - r.take);

  // the uplink NCO's step changes where the (possibly held) apply lands
  if (r.apply >= 0) begin
    for (longint t = r.apply; t <= r.apply + XC_APPLY_HOLD_MAX + 2 && r.moved < 0; t++) begin
      if (xc_up_word[xc_slot(t)] - xc_up_word[xc_slot(t-1)] !=
          xc_up_word[xc_slot(t-1)] - xc_up_word[xc_slot(t-2)])
        r.moved = t;
    end
  end

  // EXACT rises by the first apply that follows, which may be held, and without one within two
  // dumps (a held word) 26 clocks after the commit.
  if (r.apply >= 0)
    deadline = (r.moved >= 0) ? r.moved + XC_EXACT_SLACK : r.apply + XC_APPLY_HOLD_MAX + XC_EXACT_SLACK;
  else deadline = r.take + XC_NO_WORD_CLOCKS + XC_EXACT_SLACK;

  // EXACT falls on the commit if it was high, then rises
  was_exact = xc_exact[xc_slot(r.take - 1)];
  fell = !was_exact;
  for (longint t = r.take; t <= last - 8; t++) begin
    if (!fell && !xc_exact[xc_slot(t)] && t <= r.take + 4) fell = 1'b1;
    if (fell && r.rise < 0 && xc_exact[xc_slot(t)]) r.rise = t;
  end
  check(fell, $sformatf("EXACT cleared by the commit taken at clock %0d", r.take));
  check(r.rise >= 0 && r.rise <= deadline, $sformatf(
        "%s commit taken at clock %0d, %0d clocks before the apply (uplink on the new word from %0d): EXACT from clock %0d, by %0d expected",
        kind == 0 ? "M/N" : "coherent", r.take, r.distance, r.moved, r.rise, deadline));

  if (use_dac && r.rise >= 0) r.lag = xc_lag(a, r.rise, coherent_before, rho0, step0, rho1);
  if (verbose)
    $display("  %s commit %0d clocks before the apply: uplink moved %0d, EXACT %0d clocks after the take, DAC lag %.2f",
             kind == 0 ? "M/N" : "coherent", r.distance, r.moved - r.apply, r.rise - r.take, r.lag);
  xc_results.push_back(r);
endtask

// the ratio now in force and the one to change to
int xc_m = 240;
int xc_n = 221;

task automatic xc_mn_commit(input int distance, input bit use_dac);
  real rho0;
  xc_result_t r;
  rho0 = $itor(xc_m) / $itor(xc_n);
  begin
    int t;
    t = xc_m;
    xc_m = xc_n;
    xc_n = t;
  end
  cfg_write(RBX_BLK_XNCO, RBX_XNCO_W_M, 32'(xc_m));
  cfg_write(RBX_BLK_XNCO, RBX_XNCO_W_N, 32'(xc_n));
  xc_timed_commit(distance);
  xc_analyse(0, 1'b1, rho0, 0.0, $itor(xc_m) / $itor(xc_n), use_dac, r);
endtask

task automatic xc_coherent_commit(input int distance, input real up_hz);
  real nc_hz;
  real step0;
  longint fcw;
  xc_result_t r;
  nc_hz = up_hz * $itor(xc_m) / $itor(xc_n) + XC_NONCOHERENT_OFFSET_HZ;
  fcw = u_ref.hz_to_fcw(nc_hz);
  step0 = $itor(fcw) / (2.0 ** RBX_NCO_W);
  xnco_write(1'b1, 1'b0, xc_m, xc_n, nc_hz);
  commit(1 << RBX_GRP_XNCO, 100);
  wait_clocks(XC_PRE_FIRST + 64);
  xnco_write(1'b1, 1'b1, xc_m, xc_n, nc_hz);
  xc_timed_commit(distance);
  xc_analyse(1, 1'b0, 0.0, step0, $itor(xc_m) / $itor(xc_n), 1'b1, r);
endtask

// Every distance from 1 to 19 clocks and some farther, for each kind; the lag of every change
// against the median.
task automatic xc_summary(input bit need_distances);
  real lags[$];
  real reference;
  for (int kind = 0; kind < 2; kind++) begin
    bit seen[64];
    int far;
    bit any;
    any = 1'b0;
    far = 0;
    foreach (seen[d]) seen[d] = 1'b0;
    foreach (xc_results[k]) begin
      if (xc_results[k].kind == kind && xc_results[k].distance >= 0) begin
        any = 1'b1;
        if (xc_results[k].distance < 64) seen[xc_results[k].distance] = 1'b1;
        if (xc_results[k].distance >= 20) far++;
      end
    end
    if (need_distances && (kind == 0 || any)) begin
      for (int d = 1; d <= 19; d++)
      check(seen[d], $sformatf("%s commit %0d clocks before an apply made", kind == 0 ?
                               "M/N" : "coherent", d));
      check(far >= 8, $sformatf("%0d %s commits 20 or more clocks before an apply", far,
                                kind == 0 ? "M/N" : "coherent"));
    end
  end

  foreach (xc_results[k]) if (xc_results[k].lag != 0.0) lags.push_back(xc_results[k].lag);
  if (lags.size() == 0) return;
  lags.sort();
  reference = lags[lags.size()/2];
  $display("downlink slope change at the DAC %.2f clocks after EXACT rises (median of %0d commits)",
           reference, lags.size());
  check(reference >= 0.0 && reference <= XC_LAG_MAX, $sformatf(
        "DAC lag %.2f clocks within 0 to %.0f", reference, XC_LAG_MAX));
  foreach (xc_results[k]) begin
    if (xc_results[k].lag != 0.0)
      check(xc_results[k].lag - reference <= XC_LAG_TOL &&
                reference - xc_results[k].lag <= XC_LAG_TOL, $sformatf(
            "%s commit %0d clocks before the apply: downlink slope changed %.2f clocks after EXACT rose, %.2f expected",
            xc_results[k].kind == 0 ? "M/N" : "coherent", xc_results[k].distance,
            xc_results[k].lag, reference));
  end
endtask

task automatic xc_setup_downlink();
  xnco_write(1'b1, 1'b1, xc_m, xc_n, 0.0);
  dlmod_write(1'b1, 0.9, 0.0, 1'b0, 2000.0, 0.0, 0.0);
endtask

task automatic test_xnco_commit_sweep();
  cpll_setup_t setup;
  longint unsigned clocks;
  longint unsigned checks_before;
  real up_hz;
  set_watchdog(1_500_000);
  start_up();
  uplink_carrier(0.5, XC_OFFSET_HZ, 0.0, 80.0);
  ddc_enable();
  setup = cpll_default(XC_OFFSET_HZ + 100.0);
  setup.track_bl_hz = 1000.0;
  setup.track_d = 3;
  cpll_write(setup);
  xc_setup_downlink();
  commit((1 << RBX_GRP_DDC) | (1 << RBX_GRP_CPLL) | (1 << RBX_GRP_XNCO) | (1 << RBX_GRP_DLMOD),
         2000);
  wait_lock(900_000, clocks);
  $display("carrier lock after %0d clocks", clocks);
  wait_clocks(20_000);
  true_frequency(up_hz);
  checks_before = u_dut.u_turnaround_chk.check_count;
  xc_watch = 1'b1;

  for (int d = 0; d < XC_DUMP_CLOCKS; d++) xc_mn_commit(d, 1'b1);
  for (int d = 0; d < XC_DUMP_CLOCKS; d++) xc_coherent_commit(d, up_hz);
  xc_watch = 1'b0;

  xc_summary(1'b1);
  check(carrier_locked(), "carrier lock held");
  check(u_dut.u_turnaround_chk.check_count - checks_before > 64'd50_000, $sformatf(
        "%0d clocks checked by the turnaround checker", u_dut.u_turnaround_chk.check_count -
        checks_before));
endtask

task automatic test_xnco_commit_held();
  cpll_setup_t setup;
  int words;
  longint unsigned start;
  longint unsigned checks_before;
  logic [31:0] state;
  set_watchdog(800_000);
  start_up();

  // A loop of zero gains with no uplink: the word stays at the preset.
  ddc_enable();
  setup = cpll_default(XC_OFFSET_HZ);
  setup.track_d = 3;
  cpll_write(setup);
  for (int w = RBX_CPLL_W_WIDE_K1; w <= RBX_CPLL_W_TRACK_K3; w++) cfg_write(RBX_BLK_CPLL, w, 32'd0);
  xc_setup_downlink();
  commit((1 << RBX_GRP_DDC) | (1 << RBX_GRP_CPLL) | (1 << RBX_GRP_XNCO) | (1 << RBX_GRP_DLMOD),
         2000);
  wait_clocks(4_000);
  checks_before = u_dut.u_turnaround_chk.check_count;
  xc_watch = 1'b1;
  start = cycle;
  wait_clocks(8 * XC_DUMP_CLOCKS);
  words = 0;
  foreach (xc_word_clock[w]) if (xc_word_clock[w] >= longint'(start)) words++;
  $display("constant carrier word: %0d new words in %0d clocks", words, 8 * XC_DUMP_CLOCKS);
  check(u_ref.sign_extend_fcw(u_dut.cpll_freq) == u_ref.hz_to_fcw(XC_OFFSET_HZ), $sformatf(
        "carrier word %0d, preset %0d", u_ref.sign_extend_fcw(u_dut.cpll_freq), u_ref.hz_to_fcw(
        XC_OFFSET_HZ)));
  for (int d = 0; d < XC_DUMP_CLOCKS; d++) xc_mn_commit(d, 1'b1);
  xc_summary(words > 0);

  // Loop disabled: its word returns to zero once and no new word follows.
  xc_results.delete();
  cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_CTRL, 32'd0);
  commit(1 << RBX_GRP_CPLL, 100);
  wait_clocks(1_000);
  start = cycle;
  for (int k = 0; k < 8; k++) begin
    xc_mn_commit(0, 1'b0);
    wait_clocks(200 + 37 * k);
  end
  words = 0;
  foreach (xc_word_clock[w]) if (xc_word_clock[w] >= longint'(start)) words++;
  check(words == 0, $sformatf("%0d carrier words with the loop disabled", words));
  xc_watch = 1'b0;
  stat_read(RBX_BLK_XNCO, RBX_XNCO_S_STATE, state);
  check(state[RBX_XNCO_STATE_EXACT], $sformatf("XNCO STATE 0x%08h: EXACT with a held carrier word",
                                               state));
  check(u_dut.u_turnaround_chk.check_count - checks_before > 64'd20_000, $sformatf(
        "%0d clocks checked by the turnaround checker", u_dut.u_turnaround_chk.check_count -
        checks_before));
endtask
