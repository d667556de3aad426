// tc_cmdrx: the command-receiver build end to end, from acquisition to bits on both interfaces
// About 1.7e6 clocks.

bit cmdrx_quiet_watch = 1'b0;
int unsigned cmdrx_quiet_errors = 0;

always @(posedge clk) begin
  if (cmdrx_quiet_watch && (dac_data !== '0 || tm_clk !== 1'b0)) begin
    if (cmdrx_quiet_errors == 0)
      $display("dac_data %0d, tm_clk %b at clock %0d", dac_data, tm_clk, cycle);
    cmdrx_quiet_errors++;
  end
end

// Blocks of absent units are reserved as a whole: every offset refused, reads zero.
task automatic cmdrx_check_blocks();
  logic [31:0] data;
  bit err;
  for (int b = 0; b < 16; b++) begin
    bit present;
    present = u_ref.block_in_build(4'(b));
    for (int w = 0; w < 64; w += 21) begin
      u_apb.read({4'(b), 6'(w), 2'b00}, data, err);
      if (!present)
        check(err && data == '0, $sformatf(
              "read of absent block 0x%0h word %0d: PSLVERR %0d, data 0x%08h", b, w, err, data));
    end
    if (!present) begin
      u_apb.write({4'(b), 8'h00}, 32'h0000_0001, err);
      check(err, $sformatf("write to absent block 0x%0h refused", b));
    end
  end
  check(!u_ref.block_in_build(RBX_BLK_XNCO) && !u_ref.block_in_build(RBX_BLK_RACQ) &&
            !u_ref.block_in_build(RBX_BLK_RDLL) && !u_ref.block_in_build(RBX_BLK_RGEN) &&
            !u_ref.block_in_build(RBX_BLK_DLMOD) && u_ref.block_in_build(RBX_BLK_TCD),
        "model of the command receiver's map");

  // commit bits of absent groups are ignored
  reg_write(RBX_SYS_COMMIT, (32'd1 << RBX_GRP_XNCO) | (32'd1 << RBX_GRP_RACQ) |
            (32'd1 << RBX_GRP_RDLL) | (32'd1 << RBX_GRP_RGEN) | (32'd1 << RBX_GRP_DLMOD));
  reg_read(RBX_SYS_COMMIT, data);
  check(data == '0, $sformatf("COMMIT 0x%08h after requesting absent groups", data));
endtask

localparam real CMDRX_OFFSET_HZ = -190.0e3;
localparam real CMDRX_RATE_HZ_S = 10.0e3;

task automatic test_tc_cmdrx();
  real amp;
  real doppler;
  cpll_setup_t carrier;
  tcd_setup_t tc;
  logic [31:0] data;
  logic [31:0] flags;
  acq_status_t acq;
  longint unsigned clocks;
  set_watchdog(5_000_000);
  start_up();
  cmdrx_quiet_watch = 1'b1;
  check(BUILD == RBX_BUILD_CMDRX, "built as the command receiver");
  reg_read(RBX_SYS_ID, data);
  check(data == u_ref.id_value() && data[1:0] == 2'd2, $sformatf("ID 0x%08h", data));
  cmdrx_check_blocks();

  // acquisition at -190 kHz on a +10 kHz/s ramp, hand-over, lock
  tc_uplink(CMDRX_OFFSET_HZ, CMDRX_RATE_HZ_S, 75.0, 64.0e3, 32.0e3, 0, amp);
  carrier = tc_cpll_setup(0.0, amp);
  carrier.timeout = ACQ_PULL_IN_TIMEOUT;
  tc = tcd_default(64.0e3, 32.0e3);
  ddc_enable();
  acq_write(1'b0, 1'b1, 1, ACQ_THRESH_1BLOCK);
  cpll_write_acq(carrier);
  tcd_write(tc, 1'b1);
  u_tc.set_bit_period(u_ref.tc_bit_clocks(32.0e3));
  u_tc.content_check = 1'b1;
  commit((1 << RBX_GRP_DDC) | (1 << RBX_GRP_ACQ) | (1 << RBX_GRP_CPLL) | (1 << RBX_GRP_TCD), 2000);
  tc_serial_base = u_tc.serial_bits.size();
  wait_flags(32'd1 << RBX_FLAG_ACQ_DONE, 4 * ACQ_SEARCH_CLOCKS, "acquisition", flags, clocks);
  acq_read_status(acq);
  $display("acquisition done after %0d clocks, bin %0d (%.0f Hz)", clocks, acq.peak_bin,
           acq.peak_bin * ACQ_BIN_HZ);
  check(acq.found, "acquisition found the carrier");
  wait_lock(TC_CARRIER_LOCK_MAX, clocks);
  $display("carrier lock %0d clocks after acquisition", clocks);
  cpll_read_doppler(doppler);
  $display("carrier loop at %.0f Hz", doppler);

  // commands out on both interfaces
  tc_wait_bit_lock(1_000_000, clocks);
  $display("bit lock %0d clocks after carrier lock", clocks);
  tc_lock_watch = 1'b1;
  tc_wait_bits(600, 1_400_000);
  tc_lock_watch = 1'b0;
  check(tc_lock_drops == 0, "bit lock held");
  check(carrier_locked(), "carrier lock held on the ramp");
  tc_check_bits_word(u_ref.tc_bit_clocks(32.0e3));
  tc_drain(1000);
  tc_stream_checks(0);

  // quiet downlink, and no flag of an absent unit
  cmdrx_quiet_watch = 1'b0;
  check(cmdrx_quiet_errors == 0, $sformatf("%0d clocks with dac_data or tm_clk active",
                                           cmdrx_quiet_errors));
  read_flags(flags);
  check((flags & ((32'd1 << RBX_FLAG_RACQ_DONE) | (32'd1 << RBX_FLAG_RACQ_FAIL) |
                  (32'd1 << RBX_FLAG_RDLL_LOCK) | (32'd1 << RBX_FLAG_RDLL_LOSS) |
                  (32'd1 << RBX_FLAG_RDLL_SAT) | (32'd1 << RBX_FLAG_RACQ_SAT))) == '0, $sformatf(
        "no flag of an absent unit (FLAGS 0x%08h)", flags));
  check(flags[RBX_FLAG_TCD_LOCK], "FLAGS.TCD_LOCK set");
endtask
