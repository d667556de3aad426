// tc_stream_random, tc_overflow, tc_lock_drop_queued, tc_carrier_loss: AXI4-Stream flow control
// and loss of bit lock
// tc_stream_random 4.4e6 clocks, tc_overflow 0.8e6, tc_lock_drop_queued 0.7e6, tc_carrier_loss
// 1.2e6.

localparam real TC_STREAM_RATE = 32.0e3;
localparam real TC_STREAM_SC_HZ = 64.0e3;
localparam real TC_STREAM_CN0 = 75.0;

// uplink, carrier lock and bit lock at 32 kbit/s on 64 kHz
task automatic tc_stream_up(input tcd_setup_t tc);
  real amp;
  cpll_setup_t carrier;
  longint unsigned clocks;
  tc_uplink(30.0e3, 0.0, TC_STREAM_CN0, TC_STREAM_SC_HZ, TC_STREAM_RATE, 0, amp);
  carrier = tc_cpll_setup(30.0e3 + 100.0, amp);
  tc_receiver_up(carrier, tc);
  wait_lock(TC_CARRIER_LOCK_MAX, clocks);
  $display("carrier lock after %0d clocks", clocks);
  tc_wait_bit_lock(1_000_000, clocks);
  $display("bit lock %0d clocks after carrier lock", clocks);
endtask

// TREADY low for up to 12 bits at a time, then random, so the FIFO fills far but never full
bit tc_burst_on = 1'b0;

task automatic tc_ready_bursts();
  real bit_clocks;
  bit_clocks = u_ref.tc_bit_clocks(TC_STREAM_RATE);
  while (tc_burst_on) begin
    u_tc.set_ready_percent(0);
    wait_clocks(longint'($urandom_range(0, 12) * bit_clocks));
    u_tc.set_ready_percent(1 + $urandom_range(0, 98));
    wait_clocks(longint'($urandom_range(1, 4) * bit_clocks));
  end
endtask

task automatic test_tc_stream_random();
  int fill;
  int fill_max;
  set_watchdog(7_000_000);
  start_up();
  tc_stream_up(tcd_default(TC_STREAM_SC_HZ, TC_STREAM_RATE));
  tc_lock_watch = 1'b1;
  tc_burst_on = 1'b1;
  fork
    tc_ready_bursts();
  join_none
  fill_max = 0;
  for (int k = 0; k < 2000; k++) begin
    wait_clocks(longint'(u_ref.tc_bit_clocks(TC_STREAM_RATE)));
    tc_read_fifo(fill);
    if (fill > fill_max) fill_max = fill;
  end
  tc_burst_on = 1'b0;
  tc_lock_watch = 1'b0;
  $display("highest FIFO fill %0d", fill_max);
  check(fill_max >= 10 && fill_max <= 14, $sformatf(
        "FIFO filled to %0d under the bursts (10 to 14 expected)", fill_max));
  check(tc_lock_drops == 0, "bit lock held");
  check(u_tc.serial_checked >= 1900, $sformatf("%0d bits checked", u_tc.serial_checked));
  tc_check_soft_scale(0, 7.0, 9.0);
  tc_check_bits_word(u_ref.tc_bit_clocks(TC_STREAM_RATE));
  tc_drain(1000);
  tc_stream_checks(0);
endtask

// Serial edges since a point in time. A bit enters the outputs at its decision and reaches the
// serial edge half a symbol later, so counting from just after an edge with the FIFO empty
// counts exactly the bits that entered since.
task automatic tc_after_serial_edge();
  @(posedge tc_clk);
  @(posedge clk);
endtask

localparam int TC_OVERFLOW_EXTRA = 23;

task automatic test_tc_overflow();
  int first;
  int fill;
  logic [31:0] flags;
  logic [31:0] word;
  int edges_at_flag;
  set_watchdog(3_000_000);
  start_up();
  tc_stream_up(tcd_default(TC_STREAM_SC_HZ, TC_STREAM_RATE));
  reg_write(RBX_SYS_IRQ_EN, 32'd1 << RBX_FLAG_TCD_FIFO_OVF);
  clear_flags();
  tc_wait_bits(100, 400_000);

  // hold TREADY low from just after a serial edge with the FIFO empty
  u_tc.set_ready_percent(100);
  tc_after_serial_edge();
  wait (tc_tvalid === 1'b0);
  tc_after_serial_edge();
  u_tc.set_ready_percent(0);
  @(posedge clk);
  first = u_tc.serial_bits.size();
  check(tc_tvalid === 1'b0, "FIFO empty when TREADY goes low");

  // the 17th bit is the first that finds the FIFO full
  edges_at_flag = -1;
  while (u_tc.serial_bits.size() - first < 16 + TC_OVERFLOW_EXTRA) begin
    @(posedge clk);
    if (irq === 1'b1 && edges_at_flag < 0) edges_at_flag = u_tc.serial_bits.size() - first;
  end
  @(posedge clk);
  tc_read_fifo(fill);
  check(fill == 16, $sformatf("FIFO word %0d at the end of the hold", fill));
  u_tc.set_ready_percent(100);
  check(edges_at_flag == 16, $sformatf(
        "overflow flag after %0d serial edges of bits queued behind TREADY, 16 expected",
        edges_at_flag));
  read_flags(flags);
  check(flags[RBX_FLAG_TCD_FIFO_OVF], "FLAGS.TCD_FIFO_OVF set");
  tc_drain(1000);
  tc_read_fifo(fill);
  check(fill == 0, $sformatf("FIFO word %0d after draining", fill));
  stat_read(RBX_BLK_TCD, RBX_TCD_S_DROPS, word);
  check(word[15:0] == 16'(TC_OVERFLOW_EXTRA), $sformatf(
        "DROPS %0d after the hold, %0d expected", word[15:0], TC_OVERFLOW_EXTRA));

  // the stream holds the 16 queued bits and then goes on after the dropped ones
  tc_wait_bits(50, 200_000);
  tc_check_bits_word(u_ref.tc_bit_clocks(TC_STREAM_RATE));
  tc_drain(1000);
  tc_stream_checks(TC_OVERFLOW_EXTRA);
  begin
    int beat;
    int missing;
    missing = 0;
    beat = 0;
    while (beat < u_tc.beat_cycle.size() && u_tc.beat_cycle[beat] < u_tc.serial_cycle[first])
      beat++;
    for (int k = 0; k < 16; k++)
    if (u_tc.beat_bits[beat+k] != u_tc.serial_bits[first+k]) missing++;
    for (int k = 0; k < 20; k++)
    if (u_tc.beat_bits[beat+16+k] != u_tc.serial_bits[first+16+TC_OVERFLOW_EXTRA+k]) missing++;
    check(missing == 0, $sformatf(
          "stream is the 16 queued bits, then the bits after the %0d dropped ones (%0d differ)",
          TC_OVERFLOW_EXTRA, missing));
  end
  stat_read(RBX_BLK_TCD, RBX_TCD_S_EVENTS, word);
  check(word[23:16] == 8'd0, "no saturation event");
endtask

// Design review row 9: bit lock drops with bits queued behind TREADY. The uplink telecommand is switched off,
// so the lock windows fail, and the bits decided after that are noise and left unchecked.
task automatic test_tc_lock_drop_queued();
  tcd_setup_t tc;
  logic [31:0] flags;
  logic [31:0] bits_before;
  logic [31:0] bits_after;
  int fill;
  int queued;
  int edges;
  longint unsigned start;
  set_watchdog(3_000_000);
  start_up();
  tc = tcd_default(TC_STREAM_SC_HZ, TC_STREAM_RATE);
  tc.lock_win = 2;
  tc.loss_cnt = 1;
  tc_stream_up(tc);
  tc_wait_bits(200, 600_000);
  clear_flags();

  // two bits queued, then the modulation goes
  u_tc.set_ready_percent(0);
  tc_after_serial_edge();
  while (1) begin
    tc_read_fifo(fill);
    if (fill >= 2) break;
    wait_clocks(64);
  end
  u_gen.set_tc(0.0, TC_STREAM_SC_HZ, TC_STREAM_RATE, 0);
  u_tc.ref_valid_end = longint'(cycle);
  start = cycle;
  while (tc_lock === 1'b1) begin
    @(posedge clk);
    if (cycle - start > 40 * longint'(u_ref.tc_bit_clocks(TC_STREAM_RATE)))
      fail("bit lock holds without modulation");
  end
  $display("bit lock dropped %0d clocks after the modulation went", cycle - start);

  // nothing enters after the drop, and the queue waits with TVALID high
  wait_clocks(2 * longint'(u_ref.tc_bit_clocks(TC_STREAM_RATE)));
  tc_read_fifo(queued);
  stat_read(RBX_BLK_TCD, RBX_TCD_S_BITS, bits_before);
  edges = u_tc.serial_bits.size();
  wait_clocks(8 * longint'(u_ref.tc_bit_clocks(TC_STREAM_RATE)));
  tc_read_fifo(fill);
  stat_read(RBX_BLK_TCD, RBX_TCD_S_BITS, bits_after);
  $display("%0d bits queued when bit lock dropped", queued);
  check(queued >= 2 && queued < 16, $sformatf("%0d bits queued", queued));
  check(fill == queued, $sformatf("FIFO %0d, was %0d, with bit lock low", fill, queued));
  check(bits_after == bits_before, "BITS stands still with bit lock low");
  check(u_tc.serial_bits.size() == edges, "no serial edge with bit lock low");
  check(tc_tvalid === 1'b1, "TVALID held with bits queued");
  read_flags(flags);
  check(flags[RBX_FLAG_TCD_LOSS], "FLAGS.TCD_LOSS set");

  // the queue drains in order after bit lock has gone
  tc_drain(1000);
  tc_read_fifo(fill);
  check(fill == 0, "FIFO empty after draining");
  check(u_tc.beat_bits.size() > 0 && u_tc.beat_cycle[u_tc.beat_bits.size()-1] > longint'(start),
        "queued bits taken after bit lock dropped");
  tc_stream_checks(0);
endtask

// Bit lock follows a fall of the carrier lock in the next clock, and comes back after relock.
longint tc_cpll_fall_cycle = -1;
longint tc_lock_fall_cycle = -1;
bit tc_fall_watch = 1'b0;

always @(negedge clk) begin
  if (tc_fall_watch) begin
    if (tc_cpll_fall_cycle < 0 && !carrier_locked()) tc_cpll_fall_cycle = longint'(cycle);
    if (tc_lock_fall_cycle < 0 && tc_lock !== 1'b1) tc_lock_fall_cycle = longint'(cycle);
  end
end

task automatic test_tc_carrier_loss();
  cpll_setup_t carrier;
  logic [31:0] flags;
  logic [31:0] word;
  longint unsigned clocks;
  int edges;
  real amp;
  set_watchdog(3_000_000);
  start_up();
  tc_uplink(30.0e3, 0.0, TC_STREAM_CN0, TC_STREAM_SC_HZ, TC_STREAM_RATE, 0, amp);
  carrier = tc_cpll_setup(30.0e3 + 100.0, amp);
  tc_receiver_up(carrier, tcd_default(TC_STREAM_SC_HZ, TC_STREAM_RATE));
  wait_lock(TC_CARRIER_LOCK_MAX, clocks);
  tc_wait_bit_lock(1_000_000, clocks);
  tc_wait_bits(100, 400_000);
  clear_flags();

  // carrier loop disabled, which a disabled unit takes in the next clock
  tc_fall_watch = 1'b1;
  cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_CTRL, 32'd0);
  commit(1 << RBX_GRP_CPLL, 100);
  wait_clocks(8);
  tc_fall_watch = 1'b0;
  check(tc_cpll_fall_cycle >= 0 && tc_lock_fall_cycle == tc_cpll_fall_cycle + 1, $sformatf(
        "cpll_lock low from clock %0d, tc_lock low from clock %0d (the next one expected)",
        tc_cpll_fall_cycle, tc_lock_fall_cycle));

  // no bit after the pending serial edge
  wait_clocks(longint'(u_ref.tc_bit_clocks(TC_STREAM_RATE)));
  edges = u_tc.serial_bits.size();
  wait_clocks(10 * longint'(u_ref.tc_bit_clocks(TC_STREAM_RATE)));
  check(u_tc.serial_bits.size() == edges, "no serial bit without carrier lock");
  read_flags(flags);
  check(flags[RBX_FLAG_TCD_LOSS], "FLAGS.TCD_LOSS set");
  stat_read(RBX_BLK_TCD, RBX_TCD_S_EVENTS, word);
  check(word[7:0] == 8'd1 && word[15:8] == 8'd1, $sformatf("EVENTS 0x%08h: one gain, one loss",
                                                          word));

  // carrier back, bit lock again, and the bits go on
  cpll_write(carrier);
  commit(1 << RBX_GRP_CPLL, 2000);
  wait_lock(TC_CARRIER_LOCK_MAX, clocks);
  tc_wait_bit_lock(1_000_000, clocks);
  $display("bit lock again %0d clocks after carrier lock", clocks);
  tc_wait_bits(100, 400_000);
  stat_read(RBX_BLK_TCD, RBX_TCD_S_EVENTS, word);
  check(word[7:0] == 8'd2 && word[15:8] == 8'd1, $sformatf("EVENTS 0x%08h: two gains, one loss",
                                                          word));
  check(u_tc.lock_count == 2, $sformatf("%0d bit locks seen by the decoder", u_tc.lock_count));
  tc_check_bits_word(u_ref.tc_bit_clocks(TC_STREAM_RATE));
  tc_drain(1000);
  tc_stream_checks(0);
endtask
