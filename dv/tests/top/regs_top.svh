// regs_top: register rules seen at the top
// 7.2e4 clocks.

task automatic test_regs_top();
  logic [31:0] data;
  logic [31:0] floor_before;
  bit err;
  bit read_err;
  set_watchdog(400_000);
  start_up();

  // every word of the map against the model, straight after reset
  for (int block = 0; block < 16; block++) begin
    for (int word = 0; word < 64; word++) begin
      logic [12:0] addr;
      int kind;
      addr = {block[3:0], word[5:0], 2'b00};
      kind = u_ref.reg_kind(addr);
      u_apb.read(addr, data, err);
      if (kind == u_ref.REG_RESERVED) begin
        check(err && data == '0, $sformatf(
              "reserved 0x%03h: PSLVERR %0d data 0x%08h", addr, err, data));
      end else begin
        check(!err, $sformatf("mapped 0x%03h: PSLVERR on read", addr));
        if (block != 0 && word < RBX_STAT_OFFSET)
          check(data == u_ref.cfg_reset_value(block[3:0], word), $sformatf(
                "0x%03h reads 0x%08h after reset, expected 0x%08h",
                addr,
                data,
                u_ref.cfg_reset_value(
                    block[3:0], word
                )
                ));
      end
      if (kind == u_ref.REG_RO || kind == u_ref.REG_RESERVED)
        reg_write_expect(addr, 32'hFFFF_FFFF, 1'b1, "write to a read-only or reserved word");
    end
  end

  // config words read back all 32 bits as written
  for (int block = 1; block < 16; block++) begin
    for (int word = 0; word < RBX_STAT_OFFSET; word++) begin
      logic [12:0] addr;
      logic [31:0] pattern;
      addr = {block[3:0], word[5:0], 2'b00};
      if (u_ref.reg_kind(addr) != u_ref.REG_RW || word == 0) continue;
      pattern = {addr, 8'h5A, addr} | 32'h0000_0001;
      reg_write(addr, pattern);
      reg_read(addr, data);
      check(data == pattern, $sformatf(
            "0x%03h reads 0x%08h after writing 0x%08h", addr, data, pattern));
      reg_write(addr, u_ref.cfg_reset_value(block[3:0], word));
    end
  end

  // identification and scratch
  reg_read(RBX_SYS_ID, data);
  check(data == u_ref.id_value(), $sformatf("ID 0x%08h, expected 0x%08h", data, u_ref.id_value()));
  reg_write(RBX_SYS_SCRATCH, 32'hA5C3_0F96);
  reg_read(RBX_SYS_SCRATCH, data);
  check(data == 32'hA5C3_0F96, "scratch read back");

  // errors: read-only, reserved block, misaligned, byte strobes
  reg_write_expect(RBX_SYS_ID, 32'h0, 1'b1, "write to ID");
  reg_read(RBX_SYS_ID, data);
  check(data == u_ref.id_value(), "ID unchanged after refused write");
  for (int block = 12; block < 16; block++) begin
    u_apb.read({block[3:0], 8'h00}, data, err);
    check(err && data == '0, $sformatf("read of reserved block %0d", block));
    reg_write_expect({block[3:0], 8'h04}, 32'h1, 1'b1, "write to reserved block");
  end
  for (int block = 1; block < 16; block++) begin
    if (u_ref.block_in_build(block[3:0])) continue;
    u_apb.read({block[3:0], 8'h00}, data, err);
    check(err && data == '0, $sformatf("read of block %0d, a unit not in this release", block));
  end
  u_apb.read(12'h020, data, err);
  check(err && data == '0, "read of a reserved system word");
  reg_write_expect(RBX_SYS_STATUS, 32'h1, 1'b1, "write to STATUS");
  reg_read(RBX_SYS_STATUS, data);
  check(data[RBX_STATUS_CORE_RESET] == 1'b0, "STATUS.CORE_RESET low out of reset");
  u_apb.read(RBX_SYS_SCRATCH + 12'd2, data, err);
  check(err && data == '0, "misaligned read");
  u_apb.write_strb(RBX_SYS_SCRATCH, 32'h1111_1111, 4'b0011, err);
  check(err, "partial strobe write refused");
  reg_read(RBX_SYS_SCRATCH, data);
  check(data == 32'hA5C3_0F96, "scratch unchanged after partial strobe write");
  reg_write_expect(u_ref.stat_addr(RBX_BLK_CPLL, RBX_CPLL_S_STATE), 32'h1, 1'b1,
                   "write to a status word");
  reg_write_expect(u_ref.cfg_addr(RBX_BLK_DDC, RBX_DDC_NCFG), 32'h1, 1'b1,
                   "write past the DDC config words");

  // M or N of zero refused, old value kept
  reg_write_expect(u_ref.cfg_addr(RBX_BLK_XNCO, RBX_XNCO_W_N), 32'h0, 1'b1, "N of zero");
  reg_read(u_ref.cfg_addr(RBX_BLK_XNCO, RBX_XNCO_W_N), data);
  check(data == RBX_XNCO_N_RESET, $sformatf("N kept at %0d", data));

  // commit of an idle unit clears pending at once
  cfg_write(RBX_BLK_XNCO, RBX_XNCO_W_M, 32'd880);
  cfg_write(RBX_BLK_XNCO, RBX_XNCO_W_N, 32'd749);
  u_apb.write_then_read(RBX_SYS_COMMIT, 32'd1 << RBX_GRP_XNCO, RBX_SYS_COMMIT, err, data, read_err);
  check(!err && !read_err, "COMMIT write and the read after it");
  check(data[RBX_GRP_XNCO] == 1'b0,
        "idle turnaround NCO took its commit in the clock after the request");
  wait_clocks(4);
  check(u_dut.xnco_m == 12'd880 && u_dut.xnco_n == 12'd749, "active M/N after commit");

  // a running carrier loop with long dumps holds a commit until its boundary
  ddc_enable();
  commit(1 << RBX_GRP_DDC, 2000);
  begin
    cpll_setup_t setup;
    setup = cpll_default(0.0);
    setup.wide_d = 13;
    setup.track_d = 13;
    setup.wide_bl_hz = 10.0;
    setup.track_bl_hz = 10.0;
    cpll_write(setup);
  end
  commit(1 << RBX_GRP_CPLL, 140_000);
  wait_clocks(1000);
  cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_TIMEOUT, 32'd7);
  u_apb.write_then_read(RBX_SYS_COMMIT, 32'd1 << RBX_GRP_CPLL, RBX_SYS_COMMIT, err, data, read_err);
  check(!err && !read_err, "COMMIT write and the read after it");
  check(data[RBX_GRP_CPLL] == 1'b1, "enabled carrier loop waits for its dump boundary");

  // shadow write while pending is refused and dropped
  reg_read(u_ref.cfg_addr(RBX_BLK_CPLL, RBX_CPLL_W_AMP_FLOOR), floor_before);
  reg_write_expect(u_ref.cfg_addr(RBX_BLK_CPLL, RBX_CPLL_W_AMP_FLOOR), 32'h1234, 1'b1,
                   "shadow write while pending");
  reg_read(u_ref.cfg_addr(RBX_BLK_CPLL, RBX_CPLL_W_AMP_FLOOR), data);
  check(data == floor_before, "shadow unchanged after refused write");
  begin
    longint unsigned start;
    start = cycle;
    do reg_read(RBX_SYS_COMMIT, data); while (data[RBX_GRP_CPLL] && cycle - start < 140_000);
    check(!data[RBX_GRP_CPLL], "carrier commit taken at a dump boundary");
  end

  // a commit that clears EN is taken on the next clock
  cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_CTRL, 32'd0);
  u_apb.write_then_read(RBX_SYS_COMMIT, 32'd1 << RBX_GRP_CPLL, RBX_SYS_COMMIT, err, data, read_err);
  check(!err && !read_err, "COMMIT write and the read after it");
  check(data[RBX_GRP_CPLL] == 1'b0, "commit that disables the carrier loop taken at once");
  stat_read(RBX_BLK_CPLL, RBX_CPLL_S_STATE, data);
  check(data[2:0] == RBX_CPLL_ST_IDLE, "carrier sequencer idle after disable");

  // sticky flags clear on write-one
  clear_flags();
  read_flags(data);
  check(data == '0, $sformatf("flags 0x%08h after clearing with nothing running", data));
  check(irq === 1'b0, "irq low with no flag");
endtask
