// dual_hold_offsets: a channel hold at ten offsets within one serial bit at 32 kbit/s, some with
// the stream held by backpressure, and releases while the held bit still finishes (about 5.2e6
// clocks)

localparam int HOLD_OFFSETS = 10;
localparam int HOLD_TARGETS[HOLD_OFFSETS] = '{3, 30, 120, 400, 700, 960, 1040, 1300, 1650, 1960};
localparam bit HOLD_STALL[HOLD_OFFSETS] = '{0, 1, 0, 0, 1, 0, 0, 1, 0, 0};
localparam int HOLD_STALL_CLOCKS = 1500;
localparam int HOLD_SHORT_CLOCKS = 150;

// The DTTL pulls in slowly, so bit lock after a release took from 0.4 to 1.0 M clocks in our runs.
localparam longint unsigned HOLD_RELOCK_MAX = 2_500_000;

// Clocks from a call of reg_write to the edge that ends its access phase, measured in the first
// hold and used to place the others.
int hold_write_lead = 3;

// hold state of both channels, as last written
logic [1:0] hold_bits = 2'b00;

// transfers and bit lock rises of each channel, as clocks
longint hold_takes0[$];
longint hold_takes1[$];
longint hold_lock_rise0[$];
longint hold_lock_rise1[$];
logic [1:0] hold_lock_q = 2'b00;

always @(posedge clk) begin
  if (tc_tvalid === 1'b1 && tc_tready === 1'b1) hold_takes0.push_back(longint'(cycle));
  if (tc1_tvalid === 1'b1 && tc1_tready === 1'b1) hold_takes1.push_back(longint'(cycle));
  if (tc_lock === 1'b1 && hold_lock_q[0] !== 1'b1) hold_lock_rise0.push_back(longint'(cycle));
  if (tc1_lock === 1'b1 && hold_lock_q[1] !== 1'b1) hold_lock_rise1.push_back(longint'(cycle));
  hold_lock_q <= {tc1_lock === 1'b1, tc_lock === 1'b1};
end

function automatic logic hold_clk(input bit channel);
  return channel ? tc1_clk : tc_clk;
endfunction

function automatic logic hold_bit(input bit channel);
  return channel ? tc1_bit : tc_bit;
endfunction

// events of a queue in (from, to]
function automatic int hold_count(input longint events[$], input longint from, input longint to);
  int n;
  n = 0;
  foreach (events[k]) if (events[k] > from && events[k] <= to) n++;
  return n;
endfunction

function automatic longint hold_first(input longint events[$], input longint from);
  foreach (events[k]) if (events[k] > from) return events[k];
  return -1;
endfunction

task automatic hold_events(input bit channel, output longint rises[$], output longint falls[$],
                           output longint takes[$], output longint lock_rises[$]);
  rises = channel ? chan_rise1 : chan_rise0;
  falls = channel ? chan_fall1 : chan_fall0;
  takes = channel ? hold_takes1 : hold_takes0;
  lock_rises = channel ? hold_lock_rise1 : hold_lock_rise0;
endtask

task automatic hold_write(input logic [1:0] bits, output longint t);
  hold_bits = bits;
  reg_write(RBX_SYS_CHAN_RESET, 32'(bits));
  t = switch_chan_reset_clock;
endtask

// Hold one channel at offset clocks after a fall of its tc_clk. With stall, TREADY is low from a
// few bits before the hold and comes back after HOLD_STALL_CLOCKS, so that a beat is offered with
// bits queued behind it. With a short hold the release comes HOLD_SHORT_CLOCKS after the hold,
// while the bit in flight still finishes. The serial bit in flight must finish with a full
// clock (the bound checker), the offered beat must be taken and nothing else must follow it, and
// tc_lock must be low from the clock after the write.
task automatic hold_at(input bit channel, input int offset, input bit stall, input bit short_hold,
                       output longint t, output longint released);
  longint fall;
  longint call;
  longint rises[$];
  longint falls[$];
  longint takes[$];
  longint lock_rises[$];
  longint period;
  logic clk_at_write;
  logic [1:0] bits;
  int n_rises;
  int n_takes;
  bit dropped;
  string what;
  period = longint'(u_ref.tc_bit_clocks(CHAN_TC_RATE));
  what = $sformatf("channel %0d, offset %0d", channel, offset);
  if (stall) what = {what, ", stalled"};
  if (short_hold) what = {what, ", short hold"};
  chan_ready(channel, stall ? 0 : 100);
  wait_clocks(4 * period);
  check(chan_tc_lock(channel) === 1'b1, $sformatf("%s: bit lock before the hold", what));
  if (stall) check(chan_tvalid(channel) === 1'b1, $sformatf("%s: beat offered before the hold", what));

  // a fall of tc_clk, then the write placed offset clocks after it
  @(negedge clk);
  while (!(hold_clk(channel) === 1'b0 && (channel ? chan_clk_q[1] : chan_clk_q[0]) === 1'b1))
    @(negedge clk);
  fall = longint'(cycle);
  while (longint'(cycle) < fall + offset - hold_write_lead) @(negedge clk);
  call = longint'(cycle);
  bits = hold_bits;
  bits[channel] = 1'b1;
  hold_write(bits, t);
  if (hold_write_lead == 3 && t - call != 3) hold_write_lead = int'(t - call);
  clk_at_write = hold_clk(channel);
  $display("%s: fall in %0d, hold written in %0d (offset %0d), tc_clk %b", what, fall, t,
           t - fall, clk_at_write);

  released = -1;
  if (short_hold) begin
    while (longint'(cycle) < t + HOLD_SHORT_CLOCKS - hold_write_lead) @(negedge clk);
    bits = hold_bits;
    bits[channel] = 1'b0;
    hold_write(bits, released);
    check(released < t + period, $sformatf("%s: release in %0d, inside the bit in flight", what,
                                         released));
  end
  if (stall) begin
    wait_clocks(HOLD_STALL_CLOCKS);
    chan_ready(channel, 100);
  end
  wait_clocks(2 * period);

  // The bit in flight and the offered beat, then nothing. The first held clock is the second
  // after the write. Without backpressure a bit was loaded and waits for its rise when a beat was
  // taken in the low phase before that clock. It finishes, unless a short hold releases the
  // channel before its rise, which drops it.
  check(chan_lock_fall[channel] == t + 2, $sformatf(
        "%s: tc_lock low from clock %0d, the first held clock after the write in %0d", what,
        chan_lock_fall[channel], t));
  hold_events(channel, rises, falls, takes, lock_rises);
  n_rises = hold_count(rises, t, longint'(cycle));
  n_takes = hold_count(takes, t, longint'(cycle));
  check(n_rises <= 1, $sformatf("%s: %0d rises of tc_clk after the write, one at most", what,
                                n_rises));
  if (!stall) begin
    int expected;
    expected = (clk_at_write === 1'b0 && hold_count(takes, fall, t + 2) > 0 && !short_hold) ? 1 : 0;
    check(n_rises == expected, $sformatf(
          "%s: %0d rises of tc_clk after the write, %0d expected for the bit in flight", what,
          n_rises, expected));
  end
  if (n_rises == 1)
    check(hold_first(rises, t) < t + period, $sformatf(
          "%s: the bit in flight rises in %0d, within a bit of the write", what, hold_first(rises, t)));
  check(hold_count(falls, t, longint'(cycle)) == n_rises + (clk_at_write === 1'b1), $sformatf(
        "%s: every tc_clk rise after the write falls again", what));
  if (stall) check(n_takes == 1, $sformatf("%s: %0d beats taken after the write, the offered one expected",
                                          what, n_takes));
  else check(n_takes <= 1, $sformatf("%s: %0d beats taken after the write", what, n_takes));
  if (!short_hold) begin
    check(hold_clk(channel) === 1'b0 && hold_bit(channel) === 1'b0 &&
              chan_tvalid(channel) === 1'b0 && chan_tc_lock(channel) === 1'b0, $sformatf(
          "%s: tc_clk, tc_bit, TVALID and tc_lock low in the hold", what));
    check(hold_count(lock_rises, t, longint'(cycle)) == 0, $sformatf("%s: tc_lock low while held",
                                                                     what));
  end
  dropped = short_hold && clk_at_write === 1'b0 && hold_count(takes, fall, t + 2) > 0;
  if (channel) u_tc1.mark(dropped);
  else u_tc.mark(dropped);
endtask

// After a release: nothing from before the hold, neither a beat nor a serial edge, until bit
// lock is back. A bit still high at the release only falls.
task automatic hold_relock(input bit channel, input longint t, input longint released,
                           input string what);
  longint rises[$];
  longint falls[$];
  longint takes[$];
  longint lock_rises[$];
  longint lock;
  longint start;
  start = cycle;
  while (chan_tc_lock(channel) !== 1'b1) begin
    wait_clocks(16);
    if (cycle - start > HOLD_RELOCK_MAX)
      fail($sformatf("%s: no bit lock within %0d clocks of the release", what, HOLD_RELOCK_MAX));
  end
  chan_wait_bits(channel, 24, CHAN_TC_BITS_MAX);
  hold_events(channel, rises, falls, takes, lock_rises);
  lock = hold_first(lock_rises, released);
  $display("%s: release in %0d, bit lock in %0d", what, released, lock);
  check(hold_count(rises, released, lock) == 0, $sformatf(
        "%s: %0d tc_clk rises between the release and the new bit lock", what,
        hold_count(rises, released, lock)));
  check(hold_count(takes, released, lock) == 0, $sformatf(
        "%s: %0d beats taken between the release and the new bit lock", what,
        hold_count(takes, released, lock)));
endtask

// The first bit after a release, held between its load and its rise, must be dropped: no bit was
// clocked since the release, so there is no bit in flight to finish. Nothing from before the hold
// may come out between the release and the new bit lock either.
task automatic hold_first_bit(input bit channel, input longint released,
                              input string what, output longint t);
  longint rises[$];
  longint falls[$];
  longint takes[$];
  longint lock_rises[$];
  longint lock;
  longint period;
  longint start;
  logic [1:0] bits;
  bit quiet;
  period = longint'(u_ref.tc_bit_clocks(CHAN_TC_RATE));
  chan_ready(channel, 100);
  start = cycle;
  @(negedge clk);
  while (chan_tc_lock(channel) !== 1'b1) begin
    @(negedge clk);
    if (cycle - start > HOLD_RELOCK_MAX)
      fail($sformatf("%s: no bit lock within %0d clocks of the release", what, HOLD_RELOCK_MAX));
  end
  lock = longint'(cycle);
  while (chan_tvalid(channel) !== 1'b1) @(negedge clk);
  bits = hold_bits;
  bits[channel] = 1'b1;
  hold_write(bits, t);
  hold_events(channel, rises, falls, takes, lock_rises);
  $display("%s: release in %0d, bit lock in %0d, first beat offered in %0d, hold written in %0d",
           what, released, lock, hold_first(takes, lock), t);
  check(hold_count(rises, released, lock) == 0, $sformatf(
        "%s: %0d tc_clk rises between the release and the new bit lock", what,
        hold_count(rises, released, lock)));
  check(hold_count(takes, released, lock) == 0, $sformatf(
        "%s: %0d beats taken between the release and the new bit lock", what,
        hold_count(takes, released, lock)));
  check(hold_count(rises, lock, t) == 0, $sformatf("%s: write before the first rise", what));
  quiet = 1'b1;
  for (int k = 0; k < 2 * period; k++) begin
    @(negedge clk);
    if (hold_clk(channel) !== 1'b0 || (cycle > t + 2 && hold_bit(channel) !== 1'b0)) quiet = 1'b0;
  end
  hold_events(channel, rises, falls, takes, lock_rises);
  check(quiet && hold_count(rises, t, longint'(cycle)) == 0, $sformatf(
        "%s: bit dropped, tc_clk low and tc_bit low from the second held clock (%0d rises after the write)",
        what, hold_count(rises, t, longint'(cycle))));
  if (channel) u_tc1.mark(1'b1);
  else u_tc.mark(1'b1);
endtask

task automatic test_dual_hold_offsets();
  longint t[2];
  longint released[2];
  longint release_all;
  string what[2];
  set_watchdog(14_000_000);
`ifndef RBX_TC_SERIAL_CHK
  check(1'b0, "serial output checker bound");
`endif
  chan_tc_up();

  // two offsets a round, one on each channel, then both released and relocked
  for (int round = 0; round < HOLD_OFFSETS / 2; round++) begin
    for (int channel = 0; channel < 2; channel++) begin
      int k;
      k = 2 * round + channel;
      hold_at(channel[0], HOLD_TARGETS[k], HOLD_STALL[k], 1'b0, t[channel], released[channel]);
      what[channel] = $sformatf("channel %0d, offset %0d", channel, HOLD_TARGETS[k]);
    end
    chan_ready(1'b0, 70);
    chan_ready(1'b1, 70);
    hold_write(2'b00, release_all);
    fork
      hold_relock(1'b0, t[0], release_all, what[0]);
      hold_relock(1'b1, t[1], release_all, what[1]);
    join
  end

  // releases while the bit in flight still finishes, channel 0 before the rise of a loaded bit
  // and channel 1 in the high phase, then the first bit after each release held before its rise
  hold_at(1'b0, 400, 1'b0, 1'b1, t[0], released[0]);
  hold_at(1'b1, 1300, 1'b0, 1'b1, t[1], released[1]);
  fork
    begin
      longint t_first;
      hold_first_bit(1'b0, released[0], "channel 0, first bit after a short hold", t_first);
    end
    begin
      longint t_first;
      hold_first_bit(1'b1, released[1], "channel 1, first bit after a short hold", t_first);
    end
  join
  hold_write(2'b00, release_all);
  wait_clocks(4 * longint'(u_ref.tc_bit_clocks(CHAN_TC_RATE)));
  for (int channel = 0; channel < 2; channel++) begin
    longint rises[$];
    longint falls[$];
    longint takes[$];
    longint lock_rises[$];
    hold_events(channel[0], rises, falls, takes, lock_rises);
    check(hold_count(rises, release_all, longint'(cycle)) == 0 &&
              hold_count(takes, release_all, longint'(cycle)) == 0 &&
              hold_count(lock_rises, release_all, longint'(cycle)) == 0, $sformatf(
          "channel %0d: nothing on the outputs in the 4 bits after the last release", channel));
  end

`ifdef RBX_TC_SERIAL_CHK
  $display("serial checker: %0d and %0d high phases checked, shortest %0d and %0d clocks",
           u_dut.u_tc_serial_chk.high_checked, u_dut.u_tc1_serial_chk.high_checked,
           u_dut.u_tc_serial_chk.shortest_high, u_dut.u_tc1_serial_chk.shortest_high);
  check(u_dut.u_tc_serial_chk.rises == u_tc.serial_bits.size() &&
            u_dut.u_tc1_serial_chk.rises == u_tc1.serial_bits.size(), $sformatf(
        "serial checker saw every bit (%0d and %0d, the decoders %0d and %0d)",
        u_dut.u_tc_serial_chk.rises, u_dut.u_tc1_serial_chk.rises, u_tc.serial_bits.size(),
        u_tc1.serial_bits.size()));
`endif
  chan_stream_end();
endtask
