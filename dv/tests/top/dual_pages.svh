// dual_pages: channel 1's pages, block 0xC, CHAN_RESET and ID.CHANNELS, in either channel count
// About 2.7e5 clocks with two channels and 7e3 with one.

localparam logic [12:0] CH1 = RBX_CH1_OFFSET;

// With one channel every word of channel 1's pages and of block 0xC is refused, and none of
// those writes may land in channel 0's registers.
task automatic dual_pages_one();
  logic [31:0] data;
  bit err;
  reg_write(RBX_SYS_SCRATCH, 32'h3C5A_A5C3);
  for (int block = 0; block < 16; block++) begin
    for (int word = 0; word < 64; word++) begin
      logic [12:0] addr;
      addr = CH1 | {1'b0, block[3:0], word[5:0], 2'b00};
      u_apb.read(addr, data, err);
      check(err && data == '0, $sformatf("0x%04h read: PSLVERR %0d data 0x%08h", addr, err, data));
      reg_write_expect(addr, 32'h5A5A_5A5A, 1'b1, "write to channel 1's pages");
    end
  end
  for (int word = 0; word < 64; word++) begin
    logic [12:0] addr;
    addr = {1'b0, RBX_BLK_REF, word[5:0], 2'b00};
    u_apb.read(addr, data, err);
    check(err && data == '0, $sformatf("0x%04h read: PSLVERR %0d data 0x%08h", addr, err, data));
    reg_write_expect(addr, 32'h0000_0002, 1'b1, "write to block 0xC");
  end

  // channel 0 untouched
  reg_read(RBX_SYS_SCRATCH, data);
  check(data == 32'h3C5A_A5C3, $sformatf("SCRATCH 0x%08h", data));
  reg_read(RBX_SYS_COMMIT, data);
  check(data == '0, $sformatf("COMMIT 0x%08h", data));
  reg_read(RBX_SYS_IRQ_EN, data);
  check(data == '0, $sformatf("IRQ_EN 0x%08h", data));
  for (int block = 1; block < 16; block++) begin
    if (!u_ref.block_in_build(block[3:0])) continue;
    for (int word = 0; word < u_ref.block_ncfg(block[3:0]); word++) begin
      reg_read(u_ref.cfg_addr(block[3:0], word), data);
      check(data == u_ref.cfg_reset_value(block[3:0], word), $sformatf(
            "0x%03h reads 0x%08h after the refused writes", u_ref.cfg_addr(block[3:0], word),
            data));
    end
  end

  // CHAN_RESET bit 1 reads 0 and ignores writes
  reg_write(RBX_SYS_CHAN_RESET, 32'h0000_0002);
  reg_read(RBX_SYS_CHAN_RESET, data);
  check(data == '0, $sformatf("CHAN_RESET 0x%08h after writing 2", data));
  reg_write(RBX_SYS_CHAN_RESET, 32'h0000_0003);
  reg_read(RBX_SYS_CHAN_RESET, data);
  check(data == 32'h1, $sformatf("CHAN_RESET 0x%08h after writing 3", data));
  reg_write(RBX_SYS_CHAN_RESET, 32'h0);
  reg_read(RBX_SYS_CHAN_RESET, data);
  check(data == '0, $sformatf("CHAN_RESET 0x%08h after writing 0", data));
endtask

// channel 1's pages against the map, reset values and channel 0's idle status words
task automatic dual_pages_map();
  logic [31:0] data;
  logic [31:0] data0;
  bit err;
  for (int block = 0; block < 16; block++) begin
    for (int word = 0; word < 64; word++) begin
      logic [12:0] addr;
      int kind;
      addr = CH1 | {1'b0, block[3:0], word[5:0], 2'b00};
      kind = u_ref.reg_kind(addr);
      u_apb.read(addr, data, err);
      if (kind == u_ref.REG_RESERVED) begin
        check(err && data == '0, $sformatf("reserved 0x%04h: PSLVERR %0d data 0x%08h", addr, err,
                                           data));
        reg_write_expect(addr, 32'h5A5A_5A5A, 1'b1, "write to a reserved word of channel 1");
        continue;
      end
      check(!err, $sformatf("0x%04h: PSLVERR on read", addr));
      if (block == 0) begin
        check(data == '0, $sformatf("0x%04h reads 0x%08h after reset", addr, data));
      end else if (word < RBX_STAT_OFFSET) begin
        check(data == u_ref.cfg_reset_value(block[3:0], word), $sformatf(
              "0x%04h reads 0x%08h after reset, expected 0x%08h", addr, data,
              u_ref.cfg_reset_value(block[3:0], word)));
      end else begin
        u_apb.read(addr[11:0], data0, err);
        check(data == data0, $sformatf(
              "idle status 0x%04h reads 0x%08h, channel 0's 0x%08h", addr, data, data0));
      end
      if (kind == u_ref.REG_RO)
        reg_write_expect(addr, 32'hFFFF_FFFF, 1'b1, "write to a read-only word of channel 1");
    end
  end

  // shadow words of channel 1 read back as written and leave channel 0's alone
  for (int block = 1; block < 16; block++) begin
    if (!u_ref.block_per_channel(block[3:0])) continue;
    for (int word = 1; word < u_ref.block_ncfg(block[3:0]); word++) begin
      logic [12:0] addr;
      logic [31:0] pattern;
      addr = CH1 | u_ref.cfg_addr(block[3:0], word);
      pattern = {3'b101, addr, 3'b010, addr} | 32'h1;
      reg_write(addr, pattern);
      reg_read(addr, data);
      reg_read(addr[11:0], data0);
      check(data == pattern && data0 == u_ref.cfg_reset_value(block[3:0], word), $sformatf(
            "0x%04h reads 0x%08h after writing 0x%08h, channel 0's 0x%08h", addr, data, pattern,
            data0));
      reg_write(addr, u_ref.cfg_reset_value(block[3:0], word));
    end
  end

  // only channel 1's groups and flags exist in its block 0 words
  reg_write(CH1 | RBX_SYS_IRQ_EN, 32'hFFFF_FFFF);
  reg_read(CH1 | RBX_SYS_IRQ_EN, data);
  check(data == 32'(RBX_FLAG_RX_MASK), $sformatf("channel 1 IRQ_EN 0x%08h after all ones", data));
  reg_write(CH1 | RBX_SYS_IRQ_EN, 32'h0);
  reg_write(CH1 | RBX_SYS_COMMIT, (32'd1 << RBX_GRP_XNCO) | (32'd1 << RBX_GRP_RACQ) |
            (32'd1 << RBX_GRP_RDLL) | (32'd1 << RBX_GRP_RGEN) | (32'd1 << RBX_GRP_DLMOD) |
            (32'd1 << RBX_GRP_MEAS) | (32'd1 << RBX_GRP_REF));
  reg_read(CH1 | RBX_SYS_COMMIT, data);
  check(data == '0, $sformatf("channel 1 COMMIT 0x%08h after other groups' bits", data));
  reg_read(RBX_SYS_COMMIT, data);
  check(data == '0, $sformatf("channel 0 COMMIT 0x%08h after channel 1's write", data));
endtask

// block 0xC with both channels idle: the automatic policy takes the preferred channel
task automatic dual_pages_ref();
  logic [31:0] data;
  ref_state_t s;
  cfg_write(RBX_BLK_REF, RBX_REF_W_POLICY, 32'h0);
  ref_read(s);
  check(s.active == 0 && !s.lock0 && !s.lock1 && s.mode == 0 && !s.pref && s.changes == 0,
        $sformatf("reference after reset: %s", ref_text(s)));
  reg_write_expect(u_ref.cfg_addr(RBX_BLK_REF, RBX_REF_W_POLICY), 32'h3, 1'b1, "POLICY MODE 3");
  reg_read(u_ref.cfg_addr(RBX_BLK_REF, RBX_REF_W_POLICY), data);
  check(data == '0, $sformatf("POLICY 0x%08h kept after MODE 3", data));
  reg_write_expect(u_ref.stat_addr(RBX_BLK_REF, RBX_REF_S_STATE), 32'h1, 1'b1, "write to STATE");

  // a policy commit through channel 1's COMMIT is ignored
  cfg_write(RBX_BLK_REF, RBX_REF_W_POLICY, 32'(RBX_REF_MODE_CH1));
  reg_write(CH1 | RBX_SYS_COMMIT, 32'd1 << RBX_GRP_REF);
  wait_clocks(4);
  ref_read(s);
  check(s.active == 0 && s.mode == 0 && s.changes == 0, $sformatf(
        "reference after a policy commit on channel 1's COMMIT: %s", ref_text(s)));

  clear_flags();
  reg_write(RBX_SYS_IRQ_EN, 32'd1 << RBX_FLAG_REF_CHANGE);
  ref_policy(RBX_REF_MODE_AUTO, 1'b1);
  wait_clocks(2);
  ref_read(s);
  check(s.active == 1 && s.mode == 2 && s.pref && s.changes == 1, $sformatf(
        "automatic policy preferring channel 1, neither in lock: %s", ref_text(s)));
  read_flags(data);
  check(data == (32'd1 << RBX_FLAG_REF_CHANGE), $sformatf("FLAGS 0x%08h after the change", data));
  reg_read(CH1 | RBX_SYS_FLAGS, data);
  check(data == '0, $sformatf("channel 1 FLAGS 0x%08h after the change", data));
  check(irq === 1'b1, "irq from REF_CHANGE");
  clear_flags();
  wait_clocks(1);
  check(irq === 1'b0, "irq low after clearing REF_CHANGE");
  reg_write(RBX_SYS_IRQ_EN, 32'h0);

  ref_policy(RBX_REF_MODE_CH0, 1'b0);
  wait_clocks(2);
  ref_read(s);
  check(s.active == 0 && s.mode == 0 && !s.pref && s.changes == 2, $sformatf(
        "fixed policy of channel 0: %s", ref_text(s)));
  clear_flags();
endtask

// channel 1 locks on its own commit, raises its own flags and drives irq through its IRQ_EN
task automatic dual_pages_channel1();
  logic [31:0] data;
  logic [31:0] state0;
  cpll_setup_t carrier;
  ref_state_t s;
  longint unsigned clocks;
  bit err;
  bit read_err;

  uplink_carrier(DUAL_UPLINK_AMP, DUAL_OFFSET_HZ, 0.0, DUAL_UPLINK_CN0);
  dual_paths();
  carrier = dual_cpll_setup(DUAL_OFFSET_HZ + 100.0, DUAL_UPLINK_AMP);
  dual_carrier_up(1, carrier);
  rx_stat_read(1, RBX_BLK_CPLL, RBX_CPLL_S_STATE, data);
  rx_stat_read(0, RBX_BLK_CPLL, RBX_CPLL_S_STATE, state0);
  check(data[2:0] != RBX_CPLL_ST_IDLE && state0[2:0] == RBX_CPLL_ST_IDLE, $sformatf(
        "carrier loop states after channel 1's commit: %0d on channel 1, %0d on channel 0",
        data[2:0], state0[2:0]));
  ref_wait_lock(1, 1'b1, DUAL_LOCK_MAX, clocks, s);
  $display("channel 1 carrier lock after %0d clocks", clocks);
  check(!s.lock0 && s.active == 0 && s.changes == 2, $sformatf(
        "fixed policy keeps channel 0: %s", ref_text(s)));

  // its flag, not channel 0's
  rx_read_flags(1, data);
  check(data[RBX_FLAG_CPLL_LOCK] && (data & ~32'(RBX_FLAG_RX_MASK)) == '0, $sformatf(
        "channel 1 FLAGS 0x%08h", data));
  rx_read_flags(0, data);
  check(!data[RBX_FLAG_CPLL_LOCK], $sformatf("channel 0 FLAGS 0x%08h", data));
  check(irq === 1'b0, "irq low with channel 1's IRQ_EN clear");
  reg_write(CH1 | RBX_SYS_IRQ_EN, 32'd1 << RBX_FLAG_CPLL_LOCK);
  wait_clocks(1);
  check(irq === 1'b1, "irq from channel 1's CPLL_LOCK");
  reg_read(CH1 | RBX_SYS_IRQ_STATUS, data);
  check(data == (32'd1 << RBX_FLAG_CPLL_LOCK), $sformatf("channel 1 IRQ_STATUS 0x%08h", data));
  reg_read(RBX_SYS_IRQ_STATUS, data);
  check(data == '0, $sformatf("channel 0 IRQ_STATUS 0x%08h", data));
  reg_write(CH1 | RBX_SYS_IRQ_EN, 32'h0);
  wait_clocks(1);
  check(irq === 1'b0, "irq low after clearing channel 1's IRQ_EN");
  reg_write(CH1 | RBX_SYS_IRQ_EN, 32'd1 << RBX_FLAG_CPLL_LOCK);
  wait_clocks(1);
  check(irq === 1'b1, "irq back with channel 1's IRQ_EN");
  reg_write(CH1 | RBX_SYS_FLAGS, 32'd1 << RBX_FLAG_CPLL_LOCK);
  wait_clocks(1);
  check(irq === 1'b0, "irq low after clearing channel 1's CPLL_LOCK");
  reg_write(CH1 | RBX_SYS_IRQ_EN, 32'h0);

  // a pending commit of channel 1 refuses its shadow writes only
  u_apb.write_then_read(CH1 | RBX_SYS_COMMIT, 32'd1 << RBX_GRP_CPLL, CH1 | RBX_SYS_COMMIT, err,
                        data, read_err);
  check(!err && !read_err && data[RBX_GRP_CPLL], $sformatf(
        "channel 1 COMMIT 0x%08h right after a commit of its running carrier loop", data));
  reg_write_expect(CH1 | u_ref.cfg_addr(RBX_BLK_CPLL, RBX_CPLL_W_TIMEOUT), 32'h0, 1'b1,
                   "channel 1 shadow write while its group is pending");
  reg_write_expect(u_ref.cfg_addr(RBX_BLK_CPLL, RBX_CPLL_W_TIMEOUT), 32'h0, 1'b0,
                   "channel 0 shadow write while channel 1's group is pending");
  rx_page = 1'b1;
  commit(1 << RBX_GRP_CPLL, 2000);
  rx_page = 1'b0;

  // held by CHAN_RESET: status at reset values and out of lock, channel 0 untouched
  reg_write(RBX_SYS_CHAN_RESET, 32'h2);
  reg_read(RBX_SYS_CHAN_RESET, data);
  check(data == 32'h2, $sformatf("CHAN_RESET 0x%08h after writing 2", data));
  wait_clocks(2);
  rx_stat_read(1, RBX_BLK_CPLL, RBX_CPLL_S_STATE, data);
  check(data == state0, $sformatf("held channel 1 carrier STATE 0x%08h, idle channel 0's 0x%08h",
                                  data, state0));
  ref_read(s);
  check(!s.lock1, $sformatf("held channel 1 out of lock: %s", ref_text(s)));
  reg_write(RBX_SYS_CHAN_RESET, 32'h0);
  reg_read(RBX_SYS_CHAN_RESET, data);
  check(data == '0, $sformatf("CHAN_RESET 0x%08h after writing 0", data));
endtask

task automatic test_dual_pages();
  logic [31:0] data;
  set_watchdog(CHANNELS == 2 ? 1_500_000 : 200_000);
  start_up();
  reg_read(RBX_SYS_ID, data);
  check(data[RBX_ID_CHANNELS_LSB+:RBX_ID_CHANNELS_W] == CHANNELS[1:0] && data == u_ref.id_value(),
        $sformatf("ID 0x%08h with %0d channels", data, CHANNELS));
  if (CHANNELS == 1) begin
    dual_pages_one();
  end else begin
    dual_pages_map();
    dual_pages_ref();
    dual_pages_channel1();
  end
endtask
