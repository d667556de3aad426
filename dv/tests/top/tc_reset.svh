// tc_reset_core, tc_reset_apb: each reset alone while bits flow, and a transfer in the first
// clock after it ends
// tc_reset_core 1.6e6 clocks, tc_reset_apb 0.8e6.

// A pin released a third of a period after an edge is sampled at the next edge, and the domain
// leaves reset at the edge after that, which starts its first clock.

task automatic test_tc_reset_core();
  tcd_setup_t tc;
  longint unsigned clocks;
  logic [31:0] data;
  int fill;
  int beats;
  bit err;
  set_watchdog(3_000_000);
  start_up();
  tc = tcd_default(TC_STREAM_SC_HZ, TC_STREAM_RATE);
  tc_stream_up(tc);
  tc_wait_bits(200, 600_000);

  // bits queued behind TREADY, and a half-written shadow
  u_tc.set_ready_percent(0);
  wait_clocks(5 * longint'(u_ref.tc_bit_clocks(TC_STREAM_RATE)) + $urandom_range(0, 1999));
  cfg_write(RBX_BLK_TCD, RBX_TCD_W_COSTAS_K1, 32'd0);

  // Just after a serial edge every queued bit has been clocked out and the next decision is
  // half a symbol away, so the reset flushes exactly the bits counted here.
  tc_after_serial_edge();
  tc_read_fifo(fill);
  check(fill >= 4, $sformatf("%0d bits queued before the core reset", fill));

  // rst_n alone, with TREADY high from here on
  @(posedge clk);
  #(CLK_PERIOD_NS / 3.0);
  rst_n = 1'b0;
  u_ref.reset_core();
  u_tc.mark(1'b0);
  beats = u_tc.beat_bits.size();
  u_tc.set_ready_percent(100);
  wait_clocks(3);
  for (int k = 0; k < 40; k++) begin
    @(negedge clk);
    check(tc_tvalid === 1'b0 && tc_tdata === 8'd0 && tc_bit === 1'b0 && tc_clk === 1'b0 &&
              tc_lock === 1'b0, "telecommand outputs low in core reset");
  end
  check(u_tc.beat_bits.size() == beats, "no transfer in core reset");
  u_apb.read(u_ref.stat_addr(RBX_BLK_TCD, RBX_TCD_S_STATE), data, err);
  // The reset configuration has a zero symbol-rate word, which the range rule counts as out
  // of range, so STATE reads RANGE alone.
  check(!err && data == 32'd1 << RBX_TCD_STATE_RANGE, $sformatf(
        "TCD STATE 0x%08h in core reset", data));
  u_apb.read(u_ref.stat_addr(RBX_BLK_TCD, RBX_TCD_S_FIFO), data, err);
  check(!err && data == 32'd0, $sformatf("TCD FIFO 0x%08h in core reset", data));
  u_apb.read(u_ref.stat_addr(RBX_BLK_TCD, RBX_TCD_S_BITS), data, err);
  check(!err && data == 32'd0, $sformatf("TCD BITS 0x%08h in core reset", data));

  // release, with TREADY high and an APB read in the first clock after it
  @(posedge clk);
  #(CLK_PERIOD_NS / 3.0);
  rst_n = 1'b1;
  u_apb.read(u_ref.cfg_addr(RBX_BLK_TCD, RBX_TCD_W_COSTAS_K1), data, err);
  check(!err && data == 32'd0, "TCD shadow kept through the core reset");
  check(u_apb.last_wait_states == 0, "no wait state in the first clock after the core reset");
  check(u_tc.beat_bits.size() == beats, "no transfer from the emptied FIFO after the core reset");
  check(tc_tvalid === 1'b0, "TVALID low after the core reset");

  // the committed set comes back and the bits flow again
  tc_serial_base = u_tc.serial_bits.size();
  wait_lock(TC_CARRIER_LOCK_MAX, clocks);
  $display("carrier lock after the core reset in %0d clocks", clocks);
  tc_wait_bit_lock(1_000_000, clocks);
  $display("bit lock %0d clocks after carrier lock", clocks);
  tc_wait_bits(200, 600_000);
  tc_check_bits_word(u_ref.tc_bit_clocks(TC_STREAM_RATE));
  tc_drain(1000);
  tc_stream_checks(0);
  check(u_tc.stream_flushed == fill, $sformatf("%0d bits flushed by the core reset, %0d queued",
                                               u_tc.stream_flushed, fill));
endtask

task automatic test_tc_reset_apb();
  tcd_setup_t tc;
  logic [31:0] data;
  logic [7:0] first_data;
  int fill;
  int beats;
  int serial_before;
  bit err;
  bit taken;
  set_watchdog(2_000_000);
  start_up();
  tc = tcd_default(TC_STREAM_SC_HZ, TC_STREAM_RATE);
  tc_stream_up(tc);
  tc_wait_bits(200, 600_000);

  // bits queued behind TREADY
  u_tc.set_ready_percent(0);
  wait_clocks(6 * longint'(u_ref.tc_bit_clocks(TC_STREAM_RATE)) + $urandom_range(0, 1999));
  tc_read_fifo(fill);
  check(fill >= 5, $sformatf("%0d bits queued before the APB reset", fill));

  // presetn alone: the demodulator runs on until the reload
  serial_before = u_tc.serial_bits.size();
  @(posedge clk);
  #(CLK_PERIOD_NS / 3.0);
  presetn = 1'b0;
  u_ref.reset_registers();
  wait_clocks(3);
  check(pready === 1'b0, "pready low in the APB reset");
  wait_clocks(3 * longint'(u_ref.tc_bit_clocks(TC_STREAM_RATE)));
  check(tc_lock === 1'b1, "bit lock held until the reload");
  check(u_tc.serial_bits.size() >= serial_before + 2, "serial bits go on in the APB reset");

  // release with TREADY high in the first clock: the head of the queue is taken there
  beats = u_tc.beat_bits.size();
  @(posedge clk);
  #(CLK_PERIOD_NS / 3.0);
  presetn = 1'b1;
  @(posedge clk);
  #(CLK_PERIOD_NS / 10.0);
  u_tc.set_ready_percent(100);
  @(posedge clk);
  #(CLK_PERIOD_NS / 10.0);
  first_data = tc_tdata;
  check(pready === 1'b1, "pready high in the first clock after the APB reset");
  check(tc_tvalid === 1'b1 && tc_tready === 1'b1, "TVALID and TREADY high in the first clock");
  check(u_tc.beat_bits.size() == beats, "no transfer before the first clock");
  @(posedge clk);
  #(CLK_PERIOD_NS / 10.0);
  taken = (u_tc.beat_bits.size() == beats + 1);
  check(taken, "transfer taken in the first clock after the APB reset");
  if (taken) check(u_tc.soft_bits[beats] == first_data[5:0], "that transfer carried the head");

  // the reset configuration disables the demodulator, and the queue drains
  wait_clocks(4);
  check(tc_lock === 1'b0 && tc_clk === 1'b0, "bit lock and tc_clk low after the reload");
  u_apb.read(u_ref.stat_addr(RBX_BLK_TCD, RBX_TCD_S_STATE), data, err);
  check(!err && data[1:0] == 2'b00, $sformatf("TCD STATE 0x%08h after the APB reset", data));
  u_apb.read(u_ref.cfg_addr(RBX_BLK_TCD, RBX_TCD_W_CTRL), data, err);
  check(!err && data == 32'd0, "TCD CTRL at its reset value");
  tc_drain(1000);
  tc_read_fifo(fill);
  check(fill == 0, "FIFO empty after draining");
  serial_before = u_tc.serial_bits.size();
  wait_clocks(4 * longint'(u_ref.tc_bit_clocks(TC_STREAM_RATE)));
  check(u_tc.serial_bits.size() == serial_before, "no serial bits after the reload");
  u_tc.mark(1'b1);
  tc_stream_checks(0);
endtask
