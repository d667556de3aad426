// dual_chan_reset: channel resets while commands flow on both channels

localparam real CHAN_TC_RATE = 32.0e3;
localparam real CHAN_TC_SC_HZ = 64.0e3;
localparam real CHAN_TC_CN0 = 75.0;
localparam real CHAN_TC_DOPPLER_HZ = 30.0e3;
localparam longint unsigned CHAN_TC_BITS_MAX = 1_000_000;
localparam int CHAN_HOLD_CLOCKS = 4000;

// telecommand ports by channel
function automatic logic chan_tvalid(input bit channel);
  return channel ? tc1_tvalid : tc_tvalid;
endfunction

function automatic logic [7:0] chan_tdata(input bit channel);
  return channel ? tc1_tdata : tc_tdata;
endfunction

function automatic logic chan_tc_lock(input bit channel);
  return channel ? tc1_lock : tc_lock;
endfunction

task automatic chan_ready(input bit channel, input int percent);
  if (channel) u_tc1.set_ready_percent(percent);
  else u_tc.set_ready_percent(percent);
endtask

task automatic chan_wait_bit_lock(input bit channel, input longint unsigned max_clocks);
  longint unsigned start;
  start = cycle;
  while (chan_tc_lock(channel) !== 1'b1) begin
    wait_clocks(16);
    if (cycle - start > max_clocks)
      fail($sformatf("channel %0d: no bit lock within %0d clocks", channel, max_clocks));
  end
  $display("channel %0d: bit lock after %0d clocks", channel, cycle - start);
endtask

task automatic chan_wait_bits(input bit channel, input int count, input longint unsigned max_clocks);
  longint unsigned start;
  int target;
  start  = cycle;
  target = (channel ? u_tc1.serial_checked : u_tc.serial_checked) + count;
  while ((channel ? u_tc1.serial_checked : u_tc.serial_checked) < target) begin
    wait_clocks(64);
    if (cycle - start > max_clocks)
      fail($sformatf("channel %0d: %0d bits not checked within %0d clocks", channel, count,
                     max_clocks));
  end
endtask

// serial clock edges, bit lock falls and stream transfers of each channel, as clocks
longint chan_rise0[$];
longint chan_fall0[$];
longint chan_rise1[$];
longint chan_fall1[$];
longint chan_bit0[$];
longint chan_bit1[$];
logic [1:0] chan_bit_q = 2'b00;
longint chan_lock_fall[2] = '{-1, -1};
longint chan_take[2] = '{-1, -1};
logic [1:0] chan_clk_q = 2'b00;
logic [1:0] chan_lock_q = 2'b00;

always @(negedge clk) begin
  if (tc_clk === 1'b1 && chan_clk_q[0] !== 1'b1) chan_rise0.push_back(longint'(cycle));
  if (tc_clk !== 1'b1 && chan_clk_q[0] === 1'b1) chan_fall0.push_back(longint'(cycle));
  if (tc1_clk === 1'b1 && chan_clk_q[1] !== 1'b1) chan_rise1.push_back(longint'(cycle));
  if (tc1_clk !== 1'b1 && chan_clk_q[1] === 1'b1) chan_fall1.push_back(longint'(cycle));
  if (tc_lock !== 1'b1 && chan_lock_q[0] === 1'b1) chan_lock_fall[0] = longint'(cycle);
  if (tc1_lock !== 1'b1 && chan_lock_q[1] === 1'b1) chan_lock_fall[1] = longint'(cycle);
  if ((tc_bit === 1'b1) != chan_bit_q[0]) chan_bit0.push_back(longint'(cycle));
  if ((tc1_bit === 1'b1) != chan_bit_q[1]) chan_bit1.push_back(longint'(cycle));
  chan_bit_q  = {tc1_bit === 1'b1, tc_bit === 1'b1};
  chan_clk_q  = {tc1_clk === 1'b1, tc_clk === 1'b1};
  chan_lock_q = {tc1_lock === 1'b1, tc_lock === 1'b1};
end

always @(posedge clk) begin
  if (tc_tvalid === 1'b1 && tc_tready === 1'b1) chan_take[0] = longint'(cycle);
  if (tc1_tvalid === 1'b1 && tc1_tready === 1'b1) chan_take[1] = longint'(cycle);
end

// The serial bit in flight at the hold write (access clock t) finishes with a full clock: its
// rise comes as long after the last bit's fall (the symbol boundary) as the last bit's rise came
// after the fall before it, its high phase lasts as long as the last bit's, and no edge follows. The write is placed in a low phase
// after a load that shows on tc_bit, with the load before it shown as well, and tc_bit may change
// only after the fall, as the command decoder model requires of every bit.
task automatic chan_check_serial_finish(input longint rises[$], input longint falls[$],
                                        input longint bits[$], input longint t,
                                        input string what);
  longint last_rise;
  longint last_fall;
  longint before_fall;
  longint load_last;
  longint load_new;
  longint high;
  longint low;
  longint new_rises[$];
  longint new_falls[$];
  last_rise = -1;
  last_fall = -1;
  before_fall = -1;
  foreach (rises[k]) if (rises[k] <= t) last_rise = rises[k];
  foreach (falls[k]) begin
    if (falls[k] <= t) last_fall = falls[k];
    if (falls[k] < last_rise) before_fall = falls[k];
  end
  foreach (rises[k]) if (rises[k] > t) new_rises.push_back(rises[k]);
  foreach (falls[k]) if (falls[k] > t) new_falls.push_back(falls[k]);
  check(last_fall > last_rise && before_fall >= 0, $sformatf(
        "%s: hold written in a low phase of tc_clk (rise %0d, fall %0d, write %0d)", what,
        last_rise, last_fall, t));
  check(new_rises.size() == 1 && new_falls.size() == 1, $sformatf(
        "%s: one full serial clock after the hold write (%0d rises, %0d falls)", what,
        new_rises.size(), new_falls.size()));
  if (new_rises.size() == 1 && new_falls.size() == 1 && before_fall >= 0) begin
    load_last = -1;
    load_new  = -1;
    foreach (bits[k]) begin
      if (bits[k] > before_fall && bits[k] <= last_rise) load_last = bits[k];
      if (bits[k] > last_fall && bits[k] <= new_rises[0]) load_new = bits[k];
    end
    check(load_last >= 0 && load_new >= 0, $sformatf(
          "%s: both loads show on tc_bit (%0d, %0d)", what, load_last, load_new));
    high = last_fall - last_rise;
    low  = last_rise - before_fall;
    $display("%s: last bit loaded in %0d, rose in %0d, fell in %0d; bit in flight loaded in %0d, hold written in %0d, rose in %0d, fell in %0d",
             what, load_last, last_rise, last_fall, load_new, t, new_rises[0], new_falls[0]);
    check(new_rises[0] - last_fall >= low - 2 && new_rises[0] - last_fall <= low + 2, $sformatf(
          "%s: the bit in flight rises %0d clocks after the last fall, the last bit %0d", what,
          new_rises[0] - last_fall, low));
    check(new_falls[0] - new_rises[0] >= high - 1 && new_falls[0] - new_rises[0] <= high + 1,
          $sformatf("%s: high %0d clocks, the last bit %0d", what, new_falls[0] - new_rises[0],
                    high));
    foreach (bits[k]) begin
      if (bits[k] > new_rises[0]) begin
        check(bits[k] > new_falls[0], $sformatf(
              "%s: tc_bit changes in clock %0d, after the fall of tc_clk in %0d", what, bits[k],
              new_falls[0]));
      end
    end
  end
endtask

// Receivers of both channels on one telecommand uplink, channel 0 the reference under the
// automatic policy, bits flowing on both.
task automatic chan_tc_up();
  real amp;
  cpll_setup_t carrier;
  tcd_setup_t tc;
  start_up();
  tc_uplink(CHAN_TC_DOPPLER_HZ, 0.0, CHAN_TC_CN0, CHAN_TC_SC_HZ, CHAN_TC_RATE, 0, amp);
  u_gen.set_path(1, SWITCH_PATH_NS, SWITCH_PATH_RAD);
  carrier = tc_cpll_setup(CHAN_TC_DOPPLER_HZ + 100.0, amp);
  tc = tcd_default(CHAN_TC_SC_HZ, CHAN_TC_RATE);
  tc_receiver_up(carrier, tc);
  rx_page = 1'b1;
  ddc_enable();
  cpll_write(carrier);
  tcd_write(tc, 1'b1);
  commit((1 << RBX_GRP_DDC) | (1 << RBX_GRP_CPLL) | (1 << RBX_GRP_TCD), 2000);
  rx_page = 1'b0;
  u_tc1.set_bit_period(u_ref.tc_bit_clocks(CHAN_TC_RATE));
  u_tc1.content_check = 1'b1;
  switch_wait_locks(1'b1, 1'b1, TC_CARRIER_LOCK_MAX, "start");
  switch_policy_commit(RBX_REF_MODE_AUTO, 1'b0);
  switch_ref_check(1'b0, 0, "automatic policy with both channels in lock");
  chan_wait_bit_lock(1'b0, CHAN_TC_BITS_MAX);
  chan_wait_bit_lock(1'b1, CHAN_TC_BITS_MAX);
  chan_wait_bits(1'b0, 16, CHAN_TC_BITS_MAX);
  chan_wait_bits(1'b1, 16, CHAN_TC_BITS_MAX);
endtask

// A beat offered against TREADY low, and the write placed in a low phase of tc_clk after the load
// of a bit. The load shows on tc_bit only when the bit differs from the one before, so we wait for
// two bits in a row that show theirs.
task automatic chan_stall(input bit channel);
  longint unsigned start;
  bit shown;
  bit shown_before;
  logic value;
  chan_ready(channel, 0);
  start = cycle;
  while (chan_tvalid(channel) !== 1'b1) begin
    @(posedge clk);
    if (cycle - start > 20_000) fail($sformatf("channel %0d: no beat offered", channel));
  end
  shown_before = 1'b0;
  for (int b = 0; b < 12; b++) begin
    if (channel) @(negedge tc1_clk);
    else @(negedge tc_clk);
    value = channel ? tc1_bit : tc_bit;
    shown = 1'b0;
    for (int k = 0; k < 400 && !shown; k++) begin
      @(negedge clk);
      if ((channel ? tc1_bit : tc_bit) !== value) shown = 1'b1;
    end
    if (shown && shown_before) break;
    shown_before = shown;
  end
  wait_clocks(100);
endtask

task automatic chan_stream_checks(input bit channel);
  if (channel) begin
    u_tc1.compare_all();
    $display("channel 1 stream: %0d beats, %0d serial bits, %0d dropped, %0d flushed, %0d errors",
             u_tc1.beat_bits.size(), u_tc1.serial_bits.size(), u_tc1.stream_drops,
             u_tc1.stream_flushed, u_tc1.stream_errors);
    u_tc1.report();
    check(u_tc1.stream_errors == 0 && u_tc1.stream_drops == 0, "channel 1: every beat a serial bit, in order");
    check(u_tc1.serial_errors == 0 && u_tc1.align_failures == 0, "channel 1: serial bits as sent");
    check(u_tc1.timing_errors == 0 && u_tc1.range_errors == 0, "channel 1: serial timing and soft-bit range");
  end else begin
    u_tc.compare_all();
    $display("channel 0 stream: %0d beats, %0d serial bits, %0d dropped, %0d flushed, %0d errors",
             u_tc.beat_bits.size(), u_tc.serial_bits.size(), u_tc.stream_drops,
             u_tc.stream_flushed, u_tc.stream_errors);
    u_tc.report();
    check(u_tc.stream_errors == 0 && u_tc.stream_drops == 0, "channel 0: every beat a serial bit, in order");
    check(u_tc.serial_errors == 0 && u_tc.align_failures == 0, "channel 0: serial bits as sent");
    check(u_tc.timing_errors == 0 && u_tc.range_errors == 0, "channel 0: serial timing and soft-bit range");
  end
endtask

// Both streams drained, TREADY low until the serial edges of the last beats have come, and a mark
// so that serial bits without a beat at the end count as flushed rather than dropped.
task automatic chan_stream_end();
  chan_ready(1'b0, 100);
  chan_ready(1'b1, 100);
  wait_clocks(64);
  chan_ready(1'b0, 0);
  chan_ready(1'b1, 0);
  wait_clocks(longint'(2.0 * u_ref.tc_bit_clocks(CHAN_TC_RATE)));
  u_tc.mark(1'b0);
  u_tc1.mark(1'b0);
  chan_stream_checks(1'b0);
  chan_stream_checks(1'b1);
endtask

task automatic test_dual_chan_reset();
  longint t;
  longint release_clock;
  logic [7:0] held;
  bit stable;
  bit err;
  bit read_err;
  logic [RBX_APB_AW-1:0] burst_addr[$];
  logic [31:0] burst_data[$];
  int burst_idle[$];
  logic [31:0] pending;
  set_watchdog(4_000_000);
  chan_tc_up();
  switch_watch_start(0.0);

  // Channel 0, the reference, held with a beat stalled while channel 1 runs under random
  // TREADY. The reference moves, channel 1 goes on delivering, channel 0's beat stays until
  // taken and TVALID is then low, and the serial bit in flight finishes.
  chan_stall(1'b0);
  chan_reset_write(2'b01);
  t = switch_chan_reset_clock;
  held = tc_tdata;
  stable = 1'b1;
  for (int k = 0; k < 64; k++) begin
    @(negedge clk);
    if (tc_tvalid !== 1'b1 || tc_tdata !== held) stable = 1'b0;
  end
  check(stable, "channel 0: stalled beat offered and stable in the hold");
  check(chan_lock_fall[0] == t + 2, $sformatf(
        "channel 0: tc_lock low from clock %0d, the first held clock after the write in %0d",
        chan_lock_fall[0], t));
  switch_wait(1, 256, "channel 0 held");
  check(switch_to[0] == 1'b1 && switch_clock[0] == t + 3, $sformatf(
        "switch to channel 1 in clock %0d, 3 clocks after the CHAN_RESET access in %0d",
        switch_clock[0], t));
  chan_ready(1'b0, 100);
  wait_clocks(4);
  check(chan_take[0] > t, "channel 0: stalled beat taken in the hold");
  stable = 1'b1;
  for (int k = 0; k < CHAN_HOLD_CLOCKS; k++) begin
    @(negedge clk);
    if (tc_tvalid !== 1'b0) stable = 1'b0;
  end
  check(stable, "channel 0: TVALID low after the take until the release");
  check(tc_clk === 1'b0 && tc_bit === 1'b0 && tc_lock === 1'b0,
        "channel 0: tc_clk, tc_bit and tc_lock low after the last bit");
  chan_check_serial_finish(chan_rise0, chan_fall0, chan_bit0, t, "channel 0");
  u_apb.write_then_read(RBX_SYS_COMMIT, 32'd1 << RBX_GRP_TCD, RBX_SYS_COMMIT, err, pending,
                        read_err);
  check(!err && !read_err && pending[RBX_GRP_TCD] == 1'b0, $sformatf(
        "channel 0: a commit in the hold is taken in the clock after its pending bit sets (COMMIT 0x%08h)",
        pending));
  switch_ref_check(1'b1, 1, "channel 0 held");
  chan_wait_bits(1'b1, 16, CHAN_TC_BITS_MAX);
  check(chan_lock_fall[1] < t, "channel 1 kept bit lock");
  u_tc.mark(1'b0);
  chan_ready(1'b0, 70);
  chan_reset_write(2'b00);
  switch_wait_locks(1'b1, 1'b1, TC_CARRIER_LOCK_MAX, "channel 0 released");
  switch_ref_check(1'b1, 1, "channel 0 in lock again");

  // Channel 1, now the reference, held with a beat stalled through the whole hold. The
  // handshake comes in the first clock after the bit clears, and channel 1's COMMIT in the first
  // access that the bus allows after the release, the clock after that.
  chan_stall(1'b1);
  chan_reset_write(2'b10);
  t = switch_chan_reset_clock;
  held = tc1_tdata;
  switch_wait(2, 256, "channel 1 held");
  check(switch_to[1] == 1'b0 && switch_clock[1] == t + 3, $sformatf(
        "switch to channel 0 in clock %0d, 3 clocks after the CHAN_RESET access in %0d",
        switch_clock[1], t));
  switch_ref_check(1'b0, 2, "channel 1 held");
  stable = 1'b1;
  for (int k = 0; k < CHAN_HOLD_CLOCKS; k++) begin
    @(negedge clk);
    if (tc1_tvalid !== 1'b1 || tc1_tdata !== held) stable = 1'b0;
  end
  check(stable, "channel 1: stalled beat offered and stable through the hold");
  check(chan_lock_fall[1] == t + 2, $sformatf(
        "channel 1: tc_lock low from clock %0d, the first held clock after the write in %0d",
        chan_lock_fall[1], t));
  check(tc1_clk === 1'b0 && tc1_bit === 1'b0, "channel 1: tc_clk and tc_bit low after the last bit");
  chan_check_serial_finish(chan_rise1, chan_fall1, chan_bit1, t, "channel 1");

  burst_addr = '{13'(RBX_SYS_CHAN_RESET), RBX_CH1_OFFSET | 13'(RBX_SYS_COMMIT)};
  burst_data = '{32'd0, 32'd1 << RBX_GRP_TCD};
  burst_idle = '{0, 0};
  fork
    u_apb.write_burst(burst_addr, burst_data, burst_idle, err);
    begin
      // TREADY rises on the edge that ends the release write's access phase
      @(negedge clk);
      while (!(psel === 1'b1 && penable === 1'b1 && paddr == 13'(RBX_SYS_CHAN_RESET)))
        @(negedge clk);
      release_clock = longint'(cycle);
      chan_ready(1'b1, 100);
    end
  join
  check(!err, "release and channel 1's COMMIT accepted");
  check(chan_take[1] == release_clock + 1, $sformatf(
        "channel 1: stalled beat taken in clock %0d, the release written in %0d", chan_take[1],
        release_clock));
  check(switch_commit_clock == release_clock + 2, $sformatf(
        "channel 1's COMMIT accessed in clock %0d, the release in %0d", switch_commit_clock,
        release_clock));
  stable = 1'b1;
  for (int k = 0; k < 256; k++) begin
    @(negedge clk);
    if (tc1_tvalid !== 1'b0) stable = 1'b0;
  end
  check(stable, "channel 1: TVALID low after the take");
  u_tc1.mark(1'b0);
  chan_ready(1'b1, 70);

  // the commit is taken at the next symbol boundary at the latest
  for (int k = 0; k < 16; k++) begin
    reg_read(RBX_CH1_OFFSET | 13'(RBX_SYS_COMMIT), pending);
    if (pending[RBX_GRP_TCD] == 1'b0) break;
    wait_clocks(256);
  end
  $display("channel 1 COMMIT 0x%08h in clock %0d, the release in %0d", pending, cycle,
           release_clock);
  check(pending[RBX_GRP_TCD] == 1'b0, $sformatf(
        "channel 1's COMMIT 0x%08h taken within a symbol of the release", pending));

  // both channels relock and deliver again, and the reference stays
  switch_wait_locks(1'b1, 1'b1, TC_CARRIER_LOCK_MAX, "channel 1 released");
  chan_wait_bit_lock(1'b0, CHAN_TC_BITS_MAX);
  chan_wait_bit_lock(1'b1, CHAN_TC_BITS_MAX);
  chan_wait_bits(1'b0, 16, CHAN_TC_BITS_MAX);
  chan_wait_bits(1'b1, 16, CHAN_TC_BITS_MAX);
  switch_ref_check(1'b0, 2, "both channels in lock again");
  switch_watch = 1'b0;
  chan_stream_end();
endtask
