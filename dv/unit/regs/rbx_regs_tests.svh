// Test scenarios of tb_rbx_regs, selected by +TEST=<name>.

// random settings within the limits that the register file checks, for a group of either channel
function automatic logic [31:0] legal_word(input int s, input int k);
  int g = s % GRPS;
  logic [31:0] data = $urandom;
  if (data[RBX_MN_W-1:0] == '0) data[0] = 1'b1;
  if (g == RBX_GRP_CPLL && k == RBX_CPLL_W_HANDOVER)
    data[RBX_CPLL_SETTLE_LSB+:RBX_CPLL_SETTLE_W] = 8'($urandom_range(RBX_CPLL_SETTLE_MIN, 255));
  if (g == RBX_GRP_CPLL && k == RBX_CPLL_W_TRACK_K1) data = m_shadow[s][RBX_CPLL_W_WIDE_K1];
  if (g == RBX_GRP_RDLL && k == RBX_RDLL_W_CTRL)
    data[RBX_RDLL_CTRL_RCLK_LSB+:RBX_RDLL_SEL_W] = 3'($urandom_range(0, RBX_RDLL_RCLK_MAX));
  if (g == RBX_GRP_REF && k == RBX_REF_W_POLICY) data[RBX_REF_POLICY_MODE_LSB+1] = 1'b0;
  return data;
endfunction

// enable a group with random settings and wait for its commit
task automatic commit_group(input int g, input bit enable);
  logic [31:0] data;
  for (int k = 0; k < ncfg[g]; k++) begin
    data = legal_word(g, k);
    if (k == 0) data[0] = enable;
    write_expect(cfg_addr(g, k), data, 1'b0);
  end
  write_expect(commit_addr(g), 32'd1 << (g % GRPS), 1'b0);
  wait_not_pending(g, 200);
endtask

// each refused access leaves everything as it was
task automatic test_errors();
  logic [31:0] data;
  bit err;
  int g;

  read_expect(RBX_SYS_ID, ID_EXPECT, 1'b0);
  read_expect(RBX_SYS_STATUS, 32'd0, 1'b0);
  write_expect(RBX_SYS_SCRATCH, 32'hA5A5_0F0F, 1'b0);

  // read-only system registers
  write_expect(RBX_SYS_ID, 32'hFFFF_FFFF, 1'b1);
  write_expect(RBX_SYS_IRQ_STATUS, 32'hFFFF_FFFF, 1'b1);
  write_expect(RBX_SYS_STATUS, 32'hFFFF_FFFF, 1'b1);

  // reserved system words
  for (int a = RBX_SYS_CHAN_RESET + 4; a < 256; a += 4) begin
    read_expect(12'(a), 32'd0, 1'b1);
    write_expect(12'(a), 32'hFFFF_FFFF, 1'b1);
  end

  // misaligned
  for (int b = 1; b < 4; b++) begin
    read_expect(RBX_SYS_SCRATCH + 12'(b), 32'd0, 1'b1);
    write_expect(RBX_SYS_SCRATCH + 12'(b), 32'h1234_5678, 1'b1);
    read_expect(cfg_addr(RBX_GRP_DDC, 0) + 12'(b), 32'd0, 1'b1);
    write_expect(cfg_addr(RBX_GRP_DDC, 0) + 12'(b), 32'd1, 1'b1);
    read_expect(stat_addr(RBX_GRP_DDC, 0) + 12'(b), 32'd0, 1'b1);
  end

  // partial strobes
  for (int s = 0; s < 15; s++) begin
    apb_xfer(1'b1, RBX_SYS_SCRATCH, 32'hDEAD_BEEF, 4'(s), data, err);
    if (!err) fail($sformatf("write with pstrb %h accepted", s));
    apb_xfer(1'b1, cfg_addr(RBX_GRP_AGC, 1), 32'hDEAD_BEEF, 4'(s), data, err);
    if (!err) fail($sformatf("shadow write with pstrb %h accepted", s));
  end
  read_expect(RBX_SYS_SCRATCH, 32'hA5A5_0F0F, 1'b0);
  read_expect(cfg_addr(RBX_GRP_AGC, 1), reset_word[RBX_GRP_AGC][1], 1'b0);

  // unmapped and absent blocks
  for (int b = 1; b < 16; b++) begin
    g = group_of_block(4'(b));
    if (g >= 0 && present[g]) continue;
    for (int a = 0; a < 256; a += 4) begin
      read_expect({4'(b), 8'(a)}, 32'd0, 1'b1);
      write_expect({4'(b), 8'(a)}, 32'd1, 1'b1);
    end
  end

  // reserved and read-only words of present blocks
  for (int i = 0; i < GRPS; i++) begin
    if (!present[i]) continue;
    for (int k = ncfg[i]; k < WORDS; k++) begin
      read_expect(cfg_addr(i, k), 32'd0, 1'b1);
      write_expect(cfg_addr(i, k), 32'd1, 1'b1);
    end
    for (int k = 0; k < WORDS; k++) begin
      write_expect(stat_addr(i, k), 32'd1, 1'b1);
      if (k >= nstat[i]) read_expect(stat_addr(i, k), 32'd0, 1'b1);
    end
  end

  // shadow write while pending
  bnd_period = 0;
  commit_group(RBX_GRP_DDC, 1'b1);
  write_expect(RBX_SYS_COMMIT, 32'd1 << RBX_GRP_DDC, 1'b0);
  read_expect(RBX_SYS_COMMIT, 32'd1 << RBX_GRP_DDC, 1'b0);
  data = m_shadow[RBX_GRP_DDC][1];
  write_expect(cfg_addr(RBX_GRP_DDC, 1), ~data, 1'b1);
  write_expect(cfg_addr(RBX_GRP_DDC, 0), 32'd0, 1'b1);
  read_expect(cfg_addr(RBX_GRP_DDC, 1), data, 1'b0);
  write_expect(cfg_addr(RBX_GRP_AGC, 1), 32'h0000_0042, 1'b0);
  bnd_period = 4;
  wait_not_pending(RBX_GRP_DDC, 100);
  write_expect(cfg_addr(RBX_GRP_DDC, 1), ~data, 1'b0);

  // M or N of zero
  if (present[RBX_GRP_XNCO]) begin
    write_expect(cfg_addr(RBX_GRP_XNCO, RBX_XNCO_W_M), 32'd0, 1'b1);
    write_expect(cfg_addr(RBX_GRP_XNCO, RBX_XNCO_W_N), 32'd0, 1'b1);
    write_expect(cfg_addr(RBX_GRP_XNCO, RBX_XNCO_W_N), 32'h0000_1000, 1'b1);
    write_expect(cfg_addr(RBX_GRP_XNCO, RBX_XNCO_W_M), 32'hFFFF_F000, 1'b1);
    read_expect(cfg_addr(RBX_GRP_XNCO, RBX_XNCO_W_M), RBX_XNCO_M_RESET, 1'b0);
    read_expect(cfg_addr(RBX_GRP_XNCO, RBX_XNCO_W_N), RBX_XNCO_N_RESET, 1'b0);
    write_expect(cfg_addr(RBX_GRP_XNCO, RBX_XNCO_W_M), 32'd1, 1'b0);
    write_expect(cfg_addr(RBX_GRP_XNCO, RBX_XNCO_W_N), 32'd4095, 1'b0);
    write_expect(cfg_addr(RBX_GRP_XNCO, RBX_XNCO_W_FREQ_LO), 32'd0, 1'b0);
    read_expect(cfg_addr(RBX_GRP_XNCO, RBX_XNCO_W_M), 32'd1, 1'b0);
  end

  // COMMIT while the core is in reset
  @(negedge clk);
  rst_n_pin = 1'b0;
  idle(3);
  read_expect(RBX_SYS_STATUS, 32'd1 << RBX_STATUS_CORE_RESET, 1'b0);
  write_expect(RBX_SYS_COMMIT, 32'hFFF, 1'b1);
  read_expect(RBX_SYS_COMMIT, 32'd0, 1'b0);
  write_expect(RBX_SYS_COMMIT, 32'd0, 1'b1);
  @(negedge clk);
  rst_n_pin = 1'b1;
  idle(4);
  read_expect(RBX_SYS_STATUS, 32'd0, 1'b0);
endtask

function automatic logic [31:0] k1_word(input int shift, input int mant);
  return (32'(shift) << RBX_CPLL_K_SHIFT_LSB) | (32'(mant) << RBX_CPLL_K_MANT_LSB);
endfunction

// Writes a K1 pair in the given order and commits the carrier group, which the unit takes at once
// while disabled. A refused COMMIT leaves the committed copy and the pending bit alone.
task automatic commit_k1_pair(input logic [31:0] wide, input logic [31:0] track,
                              input bit track_first, input bit exp_err);
  logic [31:0] committed_wide = m_committed[RBX_GRP_CPLL][RBX_CPLL_W_WIDE_K1];
  logic [31:0] committed_track = m_committed[RBX_GRP_CPLL][RBX_CPLL_W_TRACK_K1];
  if (track_first) write_expect(cfg_addr(RBX_GRP_CPLL, RBX_CPLL_W_TRACK_K1), track, 1'b0);
  write_expect(cfg_addr(RBX_GRP_CPLL, RBX_CPLL_W_WIDE_K1), wide, 1'b0);
  if (!track_first) write_expect(cfg_addr(RBX_GRP_CPLL, RBX_CPLL_W_TRACK_K1), track, 1'b0);
  if (cpll_k1_legal(wide, track) == exp_err)
    fail($sformatf("model and test disagree on K1 pair %h %h", wide, track));
  write_expect(RBX_SYS_COMMIT, 32'd1 << RBX_GRP_CPLL, exp_err);
  read_expect(RBX_SYS_COMMIT, 32'd0, 1'b0);
  read_expect(cfg_addr(RBX_GRP_CPLL, RBX_CPLL_W_WIDE_K1), wide, 1'b0);
  read_expect(cfg_addr(RBX_GRP_CPLL, RBX_CPLL_W_TRACK_K1), track, 1'b0);
  if (dut_committed[RBX_GRP_CPLL][RBX_CPLL_W_WIDE_K1] !== (exp_err ? committed_wide : wide) ||
      dut_committed[RBX_GRP_CPLL][RBX_CPLL_W_TRACK_K1] !== (exp_err ? committed_track : track))
    fail($sformatf("committed K1 pair after the COMMIT of %h %h", wide, track));
endtask

// the value limits: settling count, K1 pair and range-clock index
task automatic test_limits();
  logic [31:0] data;
  int wide_shift;
  int track_shift;
  int wide_mant;
  int track_mant;
  bit legal;
  bnd_period = 0;

  // settling count, refused below 16 whatever the other bits
  for (int v = 0; v < RBX_CPLL_SETTLE_MIN; v++) begin
    write_expect(cfg_addr(RBX_GRP_CPLL, RBX_CPLL_W_HANDOVER), 32'(v), 1'b1);
    write_expect(cfg_addr(RBX_GRP_CPLL, RBX_CPLL_W_HANDOVER), 32'hFFFF_FF00 | 32'(v), 1'b1);
  end
  read_expect(cfg_addr(RBX_GRP_CPLL, RBX_CPLL_W_HANDOVER), RBX_CPLL_HANDOVER_RESET, 1'b0);
  write_expect(cfg_addr(RBX_GRP_CPLL, RBX_CPLL_W_HANDOVER), 32'd255, 1'b0);
  write_expect(cfg_addr(RBX_GRP_CPLL, RBX_CPLL_W_HANDOVER), 32'h0000_0100, 1'b1);
  read_expect(cfg_addr(RBX_GRP_CPLL, RBX_CPLL_W_HANDOVER), 32'd255, 1'b0);
  write_expect(cfg_addr(RBX_GRP_CPLL, RBX_CPLL_W_HANDOVER), 32'(RBX_CPLL_SETTLE_MIN), 1'b0);
  write_expect(cfg_addr(RBX_GRP_CPLL, RBX_CPLL_W_HANDOVER), 32'd17, 1'b0);
  write_expect(cfg_addr(RBX_GRP_CPLL, RBX_CPLL_W_HANDOVER), 32'h8000_0010, 1'b0);
  read_expect(cfg_addr(RBX_GRP_CPLL, RBX_CPLL_W_HANDOVER), 32'h8000_0010, 1'b0);

  // the K1 pair at reset, both zero, commits
  write_expect(RBX_SYS_COMMIT, 32'd1 << RBX_GRP_CPLL, 1'b0);
  read_expect(RBX_SYS_COMMIT, 32'd0, 1'b0);
  if (dut_committed[RBX_GRP_CPLL][RBX_CPLL_W_HANDOVER] !== 32'h8000_0010)
    fail("HANDOVER not committed");

  // wide set exactly 4^8 times the tracking set, and one mantissa step beyond
  commit_k1_pair(k1_word(0, 16'h8000), k1_word(16, 16'h8000), 1'b0, 1'b0);
  commit_k1_pair(k1_word(0, 16'h8000), k1_word(16, 16'h7FFF), 1'b0, 1'b1);
  commit_k1_pair(k1_word(5, 16'hFFFF), k1_word(21, 16'hFFFF), 1'b1, 1'b0);
  commit_k1_pair(k1_word(5, 16'hFFFF), k1_word(21, 16'hFFFE), 1'b1, 1'b1);
  commit_k1_pair(k1_word(0, 16'h0002), k1_word(15, 16'h0001), 1'b0, 1'b0);
  commit_k1_pair(k1_word(0, 16'h0002), k1_word(16, 16'h0001), 1'b0, 1'b1);
  commit_k1_pair(k1_word(63, 16'hFFFF), k1_word(63, 16'h0001), 1'b0, 1'b0);

  // tracking set exactly four times the wide set, and one step beyond
  commit_k1_pair(k1_word(2, 16'h8000), k1_word(0, 16'h8000), 1'b1, 1'b0);
  commit_k1_pair(k1_word(2, 16'h8000), k1_word(0, 16'h8001), 1'b1, 1'b1);
  commit_k1_pair(k1_word(3, 16'h8000), k1_word(0, 16'h4000), 1'b0, 1'b0);
  commit_k1_pair(k1_word(4, 16'h8000), k1_word(0, 16'h4000), 1'b0, 1'b1);
  commit_k1_pair(k1_word(63, 16'h0001), k1_word(0, 16'hFFFF), 1'b0, 1'b1);
  commit_k1_pair(k1_word(0, 16'hFFFF), k1_word(0, 16'hFFFF), 1'b1, 1'b0);

  // a zero K1 commits only with the other zero too
  commit_k1_pair(k1_word(0, 0), k1_word(4, 16'h1234), 1'b0, 1'b1);
  commit_k1_pair(k1_word(7, 16'h1234), k1_word(63, 0), 1'b0, 1'b1);
  commit_k1_pair(k1_word(7, 0), k1_word(63, 0), 1'b1, 1'b0);

  // a refused COMMIT asks for no group at all, and a legal pair reached in any order commits
  write_expect(cfg_addr(RBX_GRP_CPLL, RBX_CPLL_W_TRACK_K1), k1_word(0, 16'h4000), 1'b0);
  write_expect(cfg_addr(RBX_GRP_AGC, 0), 32'd0, 1'b0);
  write_expect(RBX_SYS_COMMIT, (32'd1 << RBX_GRP_AGC) | (32'd1 << RBX_GRP_CPLL), 1'b1);
  read_expect(RBX_SYS_COMMIT, 32'd0, 1'b0);
  write_expect(RBX_SYS_COMMIT, 32'd1 << RBX_GRP_AGC, 1'b0);
  write_expect(cfg_addr(RBX_GRP_CPLL, RBX_CPLL_W_WIDE_K1), k1_word(2, 16'h4000), 1'b0);
  write_expect(RBX_SYS_COMMIT, (32'd1 << RBX_GRP_AGC) | (32'd1 << RBX_GRP_CPLL), 1'b0);
  read_expect(RBX_SYS_COMMIT, 32'd0, 1'b0);

  // random pairs around both limits, each checked against the exact ratio
  for (int n = 0; n < 400; n++) begin
    wide_shift = $urandom_range(0, 63);
    track_shift = wide_shift + $urandom_range(0, 19) - 3;
    if (track_shift < 0 || track_shift > 63) track_shift = $urandom_range(0, 63);
    wide_mant = $urandom_range(0, 65535);
    track_mant = $urandom_range(0, 65535);
    if ($urandom_range(7) == 0) track_mant = wide_mant;
    legal = cpll_k1_legal(k1_word(wide_shift, wide_mant), k1_word(track_shift, track_mant));
    commit_k1_pair(k1_word(wide_shift, wide_mant), k1_word(track_shift, track_mant),
                   $urandom_range(1), !legal);
  end

  // the range-clock index, refused above 5 in the build with the code DLL
  if (present[RBX_GRP_RDLL]) begin
    for (int r = 0; r < 8; r++) begin
      data = 32'hFF00_FF0F | (32'(r) << RBX_RDLL_CTRL_RCLK_LSB);
      write_expect(cfg_addr(RBX_GRP_RDLL, RBX_RDLL_W_CTRL), data, r > RBX_RDLL_RCLK_MAX);
      read_expect(cfg_addr(RBX_GRP_RDLL, RBX_RDLL_W_CTRL),
                  (r > RBX_RDLL_RCLK_MAX) ? 32'hFF00_FF0F | (32'(RBX_RDLL_RCLK_MAX) <<
                  RBX_RDLL_CTRL_RCLK_LSB) : data, 1'b0);
    end
    write_expect(RBX_SYS_COMMIT, 32'd1 << RBX_GRP_RDLL, 1'b0);
  end
endtask

// commits through stand-in units that acknowledge after random delays
task automatic test_commit();
  logic [31:0] mask;
  logic [31:0] data;
  bit err;
  int g;
  bnd_period = 16;
  for (int n = 0; n < 60; n++) begin
    g = random_present_group();
    for (int k = 0; k < ncfg[g]; k++)
    if ($urandom_range(2) == 0) apb_write(cfg_addr(g, k), $urandom | 32'h1, err);
    if (g == RBX_GRP_CPLL)
      apb_write(cfg_addr(g, RBX_CPLL_W_TRACK_K1), m_shadow[g][RBX_CPLL_W_WIDE_K1], err);
    write_expect(RBX_SYS_COMMIT, 32'd1 << g, 1'b0);
    if ($urandom_range(1)) wait_not_pending(g, 400);
  end

  // several groups in one write
  mask = '0;
  for (int i = 0; i < GRPS; i++) begin
    if (present[i]) begin
      mask[i] = 1'b1;
      wait_not_pending(i, 400);
    end
  end
  write_expect(RBX_SYS_COMMIT, 32'hFFFF_FFFF, 1'b0);
  apb_read(RBX_SYS_COMMIT, data, err);
  if ((data & ~mask) != 32'd0) fail("COMMIT shows a bit of an absent group");
  for (int i = 0; i < GRPS; i++) if (present[i]) wait_not_pending(i, 400);

  // a disabled unit takes its commit on the next clock
  bnd_period = 0;
  write_expect(cfg_addr(RBX_GRP_AGC, 0), 32'd0, 1'b0);
  write_expect(RBX_SYS_COMMIT, 32'd1 << RBX_GRP_AGC, 1'b0);
  read_expect(RBX_SYS_COMMIT, 32'd0, 1'b0);
  write_expect(cfg_addr(RBX_GRP_AGC, 1), 32'h0000_1234, 1'b0);
  write_expect(RBX_SYS_COMMIT, 32'd1 << RBX_GRP_AGC, 1'b0);
  read_expect(RBX_SYS_COMMIT, 32'd0, 1'b0);
  read_expect(cfg_addr(RBX_GRP_AGC, 1), 32'h0000_1234, 1'b0);
endtask

// requests that meet in one clock
task automatic test_collide();
  logic [31:0] data;
  logic [31:0] rdata;
  bit err;
  int acks_before;
  bnd_period = 0;
  commit_group(RBX_GRP_DDC, 1'b1);
  commit_group(RBX_GRP_AGC, 1'b1);

  // shadow write in the clock the commit is acknowledged
  write_expect(RBX_SYS_COMMIT, 32'd1 << RBX_GRP_DDC, 1'b0);
  data = m_shadow[RBX_GRP_DDC][1];
  apb_xfer_hook(1'b1, cfg_addr(RBX_GRP_DDC, 1), ~data, 12'd1 << RBX_GRP_DDC, '0, rdata, err);
  if (!err) fail("shadow write in the acknowledge clock accepted");
  read_expect(RBX_SYS_COMMIT, 32'd0, 1'b0);
  read_expect(cfg_addr(RBX_GRP_DDC, 1), data, 1'b0);
  if (dut_committed[RBX_GRP_DDC][1] !== data) fail("committed copy changed by a refused write");

  // COMMIT write in the clock the same group is acknowledged
  write_expect(RBX_SYS_COMMIT, 32'd1 << RBX_GRP_DDC, 1'b0);
  acks_before = u_ddc.acks;
  apb_xfer_hook(1'b1, RBX_SYS_COMMIT, 32'd1 << RBX_GRP_DDC, 12'd1 << RBX_GRP_DDC, '0, rdata, err);
  if (err) fail("COMMIT write in the acknowledge clock refused");
  read_expect(RBX_SYS_COMMIT, 32'd0, 1'b0);
  idle(20);
  if (u_ddc.acks != acks_before + 1)
    fail("COMMIT in the acknowledge clock started a second commit");

  // COMMIT write for a group already pending
  write_expect(RBX_SYS_COMMIT, 32'd1 << RBX_GRP_AGC, 1'b0);
  write_expect(RBX_SYS_COMMIT, 32'd1 << RBX_GRP_AGC, 1'b0);
  read_expect(RBX_SYS_COMMIT, 32'd1 << RBX_GRP_AGC, 1'b0);
  acks_before = u_agc.acks;
  apb_xfer_hook(1'b0, RBX_SYS_COMMIT, 32'd0, 12'd1 << RBX_GRP_AGC, '0, rdata, err);
  if (rdata !== (32'd1 << RBX_GRP_AGC)) fail("pending not visible in the acknowledge clock");
  read_expect(RBX_SYS_COMMIT, 32'd0, 1'b0);
  idle(20);
  if (u_agc.acks != acks_before + 1) fail("repeated COMMIT gave more than one acknowledge");

  // a commit to one group leaves another group's pending write alone
  write_expect(RBX_SYS_COMMIT, (32'd1 << RBX_GRP_AGC) | (32'd1 << RBX_GRP_DDC), 1'b0);
  apb_xfer_hook(1'b1, cfg_addr(RBX_GRP_CPLL, 2), 32'h0BAD_F00D, 12'd1 << RBX_GRP_DDC, '0, rdata,
                err);
  if (err) fail("shadow write to an idle group refused");
  read_expect(RBX_SYS_COMMIT, 32'd1 << RBX_GRP_AGC, 1'b0);
  apb_xfer_hook(1'b0, RBX_SYS_ID, 32'd0, 12'd1 << RBX_GRP_AGC, '0, rdata, err);
  read_expect(RBX_SYS_COMMIT, 32'd0, 1'b0);

  // random boundaries under random traffic
  bnd_period = 3;
  random_traffic(400);
endtask

// sticky flags, clear and interrupt
task automatic test_flags();
  logic [31:0] rdata;
  bit err;
  localparam logic [31:0] FLAG_MASK = FLAG0_MASK;
  evt_rate = 0;
  read_expect(RBX_SYS_FLAGS, 32'd0, 1'b0);
  write_expect(RBX_SYS_IRQ_EN, 32'hFFFF_FFFF, 1'b0);
  read_expect(RBX_SYS_IRQ_EN, FLAG_MASK, 1'b0);
  write_expect(RBX_SYS_IRQ_EN, 32'd0, 1'b0);

  // event with the interrupt masked
  apb_xfer_hook(1'b0, RBX_SYS_ID, 32'd0, '0, 21'(1) << RBX_FLAG_CPLL_LOCK, rdata, err);
  read_expect(RBX_SYS_FLAGS, 32'd1 << RBX_FLAG_CPLL_LOCK, 1'b0);
  read_expect(RBX_SYS_IRQ_STATUS, 32'd0, 1'b0);
  if (irq !== 1'b0) fail("irq with every enable clear");

  // enable it
  write_expect(RBX_SYS_IRQ_EN, 32'd1 << RBX_FLAG_CPLL_LOCK, 1'b0);
  #1;
  if (irq !== 1'b1) fail("irq not raised on the edge after IRQ_EN was written");
  read_expect(RBX_SYS_IRQ_STATUS, 32'd1 << RBX_FLAG_CPLL_LOCK, 1'b0);

  // clear and event in the same clock: the event wins
  apb_xfer_hook(1'b0, RBX_SYS_ID, 32'd0, '0, 21'(1) << RBX_FLAG_TCD_FIFO_OVF, rdata, err);
  apb_xfer_hook(1'b1, RBX_SYS_FLAGS,
                (32'd1 << RBX_FLAG_CPLL_LOCK) | (32'd1 << RBX_FLAG_TCD_FIFO_OVF), '0,
                21'(1) << RBX_FLAG_CPLL_LOCK, rdata, err);
  if (err) fail("FLAGS clear refused");
  #1;
  read_expect(RBX_SYS_FLAGS, 32'd1 << RBX_FLAG_CPLL_LOCK, 1'b0);
  if (irq !== 1'b1) fail("irq dropped although the flag stayed set");

  // writing zeros clears nothing, writing ones clears
  write_expect(RBX_SYS_FLAGS, 32'd0, 1'b0);
  read_expect(RBX_SYS_FLAGS, 32'd1 << RBX_FLAG_CPLL_LOCK, 1'b0);
  write_expect(RBX_SYS_FLAGS, 32'hFFFF_FFFF, 1'b0);
  #1;
  if (irq !== 1'b0) fail("irq held after the flag was cleared");
  read_expect(RBX_SYS_FLAGS, 32'd0, 1'b0);

  // every flag bit
  write_expect(RBX_SYS_IRQ_EN, FLAG_MASK, 1'b0);
  for (int b = 0; b < RBX_FLAG_N; b++) begin
    apb_xfer_hook(1'b0, RBX_SYS_ID, 32'd0, '0, 21'(1) << b, rdata, err);
    read_expect(RBX_SYS_IRQ_STATUS, (32'd1 << b) & FLAG_MASK, 1'b0);
    write_expect(RBX_SYS_FLAGS, 32'd1 << b, 1'b0);
  end

  // random events under traffic
  evt_rate   = 60;
  bnd_period = 5;
  random_traffic(600);
endtask

// core reset alone in mid-traffic
task automatic test_rst_core();
  logic [31:0] half[6];
  logic [31:0] rdata;
  bit err;
  int reloads_before;
  bnd_period = 0;
  commit_group(RBX_GRP_CPLL, 1'b1);
  commit_group(RBX_GRP_DDC, 1'b1);
  commit_group(RBX_GRP_AGC, 1'b1);

  // half-written CPLL group and a pending AGC commit
  for (int k = 1; k <= 6; k++) begin
    half[k-1] = ~m_committed[RBX_GRP_CPLL][k];
    write_expect(cfg_addr(RBX_GRP_CPLL, k), half[k-1], 1'b0);
  end
  write_expect(RBX_SYS_COMMIT, 32'd1 << RBX_GRP_AGC, 1'b0);

  // rst_n falls in mid-traffic, reaching the core on the second edge
  // no boundaries, so enabled groups are still pending when the reset comes
  traffic_skip_group = RBX_GRP_CPLL;
  bnd_period = 0;
  reloads_before = u_cpll.reloads;
  fork
    random_traffic(40);
    begin
      idle($urandom_range(5, 30));
      @(negedge clk);
      rst_n_pin = 1'b0;
      @(posedge clk);
      if (core_rst_n !== 1'b1) fail("core reset before the first edge");
      @(posedge clk);
      if (core_rst_n !== 1'b1) fail("core reset before the second edge");
      @(posedge clk);
      if (core_rst_n !== 1'b0) fail("core reset not taken on the second edge");
      if (apb_rst_n !== 1'b1) fail("rst_n alone reset the register file");
    end
  join
  traffic_skip_group = -1;

  // register file works while the core is in reset
  read_expect(RBX_SYS_COMMIT, 32'd0, 1'b0);
  read_expect(RBX_SYS_STATUS, 32'd1, 1'b0);
  write_expect(RBX_SYS_COMMIT, 32'd1 << RBX_GRP_DDC, 1'b1);
  read_expect(stat_addr(RBX_GRP_CPLL, 0), stat_reset[RBX_GRP_CPLL][0], 1'b0);
  read_expect(cfg_addr(RBX_GRP_CPLL, 1), half[0], 1'b0);
  write_expect(cfg_addr(RBX_GRP_DDC, 1), 32'h0000_5555, 1'b0);
  random_traffic(30);

  // release, with an access in the first clock after the reset ends
  @(negedge clk);
  rst_n_pin = 1'b1;
  @(posedge clk);
  fork
    write_expect(RBX_SYS_COMMIT, 32'd1 << RBX_GRP_DDC, 1'b0);
    begin
      @(posedge clk);
      if (core_rst_n !== 1'b0 || cfg_reload !== 1'b0) fail("core left reset early");
      @(posedge clk);
      if (core_rst_n !== 1'b1 || cfg_reload !== 1'b1)
        fail("cfg_reload not high in the first clock after the core reset");
      @(posedge clk);
      if (cfg_reload !== 1'b0) fail("cfg_reload longer than one clock");
    end
  join
  if (u_cpll.reloads != reloads_before + 1) fail("units did not reload exactly once");
  for (int k = 1; k <= 6; k++) begin
    if (unit_active[RBX_GRP_CPLL][k] === half[k-1]) fail("unit reloaded the half-written shadow");
  end
  bnd_period = 5;
  wait_not_pending(RBX_GRP_DDC, 100);
  random_traffic(200);
endtask

// register-file reset alone in mid-traffic
task automatic test_rst_apb();
  bit stop;
  int reloads_before;
  bnd_period = 0;
  for (int i = 0; i < GRPS; i++) if (present[i]) commit_group(i, 1'b1);
  write_expect(RBX_SYS_SCRATCH, 32'hCAFE_0001, 1'b0);
  write_expect(RBX_SYS_IRQ_EN, 32'hFFFF_FFFF, 1'b0);
  evt_rate = 30;
  write_expect(RBX_SYS_COMMIT, 32'd1 << RBX_GRP_AGC, 1'b0);
  bnd_period = 9;

  // presetn falls in mid-traffic; the stalled transfer completes in the first clock after
  reloads_before = u_ddc.reloads;
  stop = 1'b0;
  fork
    while (!stop) random_access();
    begin
      idle($urandom_range(5, 30));
      @(negedge clk);
      presetn_pin = 1'b0;
      @(posedge clk);
      @(posedge clk);
      if (pready !== 1'b1) fail("register file reset before the second edge");
      @(posedge clk);
      if (pready !== 1'b0 || apb_rst_n !== 1'b0) fail("presetn not taken on the second edge");
      if (core_rst_n !== 1'b1) fail("presetn alone reset the core");
      if (irq !== 1'b0) fail("irq high in register-file reset");
      for (int i = 0; i < GRPS; i++) begin
        if (pending[i] !== 1'b0) fail("pending survived presetn");
        for (int k = 0; k < ncfg[i]; k++) begin
          if (dut_shadow[i][k] !== reset_word[i][k] || dut_committed[i][k] !== reset_word[i][k])
            fail($sformatf("group %0d word %0d not at its reset value", i, k));
        end
      end
      idle($urandom_range(1, 10));
      @(negedge clk);
      presetn_pin = 1'b1;
      stop = 1'b1;
    end
  join
  idle(2);
  if (u_ddc.reloads != reloads_before + 1) fail("units did not reload after presetn");
  for (int i = 0; i < GRPS; i++) begin
    if (!present[i]) continue;
    if (unit_active[i][0] !== m_committed[i][0]) fail("unit not back at its committed copy");
  end

  // a directed access in the first clock after presetn
  idle(10);
  @(negedge clk);
  presetn_pin = 1'b0;
  idle(6);
  @(negedge clk);
  presetn_pin = 1'b1;
  @(posedge clk);
  fork
    read_expect(RBX_SYS_SCRATCH, 32'd0, 1'b0);
    begin
      @(posedge clk);
      if (pready !== 1'b0) fail("register file left reset early");
      @(posedge clk);
      if (pready !== 1'b1 || cfg_reload !== 1'b1)
        fail("pready or cfg_reload not high in the first clock after presetn");
    end
  join
  random_traffic(200);

  // a read that waits through a whole reset completes in the first clock after it
  @(negedge clk);
  presetn_pin = 1'b0;
  idle(3);
  fork
    read_expect(RBX_SYS_ID, ID_EXPECT, 1'b0);
    begin
      idle(5);
      @(negedge clk);
      presetn_pin = 1'b1;
    end
  join
endtask

// both pins together, with and without a clock
task automatic test_rst_both();
  int reloads_before;
  bnd_period = 4;
  evt_rate   = 30;
  random_traffic(100);
  wait (psel == 1'b0);

  // stop the clock, then assert both pins
  @(negedge clk);
  clk_run = 1'b0;
  #3;
  rst_n_pin   = 1'b0;
  presetn_pin = 1'b0;
  #1;
  if (core_rst_n !== 1'b0 || apb_rst_n !== 1'b0 || pready !== 1'b0 || irq !== 1'b0)
    fail("both pins low did not reset without a clock");
  for (int i = 0; i < GRPS; i++) begin
    for (int k = 0; k < ncfg[i]; k++) begin
      if (dut_shadow[i][k] !== reset_word[i][k] || unit_active[i][k] !== reset_word[i][k])
        fail("register or unit not reset without a clock");
    end
  end
  #5;
  rst_n_pin   = 1'b1;
  presetn_pin = 1'b1;
  #5;
  reloads_before = u_dlmod.reloads;
  clk_run = 1'b1;
  @(posedge clk);
  @(posedge clk);
  if (core_rst_n !== 1'b0) fail("reset ended before the second edge");
  @(posedge clk);
  if (core_rst_n !== 1'b1 || apb_rst_n !== 1'b1 || cfg_reload !== 1'b1)
    fail("both domains did not leave reset together");
  @(posedge clk);
  if (u_dlmod.reloads != reloads_before + 1) fail("two reloads for one reset");
  random_traffic(100);

  // rst_n first, presetn later: the second pin asserts the register file at once
  @(negedge clk);
  rst_n_pin = 1'b0;
  idle(4);
  #2;
  presetn_pin = 1'b0;
  #1;
  if (apb_rst_n !== 1'b0) fail("presetn during a core reset did not act at once");
  idle(3);
  @(negedge clk);
  presetn_pin = 1'b1;
  idle(5);
  if (apb_rst_n !== 1'b1 || core_rst_n !== 1'b0) fail("register file did not leave reset alone");
  read_expect(RBX_SYS_STATUS, 32'd1, 1'b0);
  @(negedge clk);
  rst_n_pin = 1'b1;
  idle(4);
  random_traffic(100);
endtask

// random traffic with resets of either pin
task automatic test_random(input int n);
  bit stop;
  bnd_period = 6;
  evt_rate = 40;
  stop = 1'b0;
  fork
    begin
      random_traffic(n);
      stop = 1'b1;
    end
    while (!stop) begin
      idle($urandom_range(200, 2000));
      if (stop) break;
      @(negedge clk);
      case ($urandom_range(
          2
      ))
        0: rst_n_pin = 1'b0;
        1: presetn_pin = 1'b0;
        default: begin
          rst_n_pin   = 1'b0;
          presetn_pin = 1'b0;
        end
      endcase
      idle($urandom_range(1, 20));
      #($urandom_range(1, 14));
      rst_n_pin   = 1'b1;
      presetn_pin = 1'b1;
    end
  join
endtask

// one clock of channel 1's events, from 1 ns after an edge to the next edge
task automatic pulse_evt1(input logic [RBX_FLAG_N-1:0] mask);
  @(posedge clk);
  #1;
  evt1_force = mask;
  @(posedge clk);
  evt1_force <= '0;
endtask

// the addresses that exist on channel 1's page with two channels
function automatic bit page1_word_exists(input logic [11:0] addr);
  int g;
  if (addr[11:8] == RBX_BLK_SYS)
    return addr inside {RBX_SYS_COMMIT, RBX_SYS_FLAGS, RBX_SYS_IRQ_EN, RBX_SYS_IRQ_STATUS};
  g = group_of_block(addr[11:8]);
  if (g < 0 || !present[GRPS+g]) return 1'b0;
  if (addr[7:0] >= 8'h80) return (addr[7:0] - 8'h80) / 4 < nstat[GRPS+g];
  return addr[7:0] / 4 < ncfg[GRPS+g];
endfunction

// channel 1's pages, its COMMIT, FLAGS and IRQ_EN, the channel reset bits and block 0xC
task automatic test_channel1();
  localparam logic [31:0] RX_GROUPS = (32'd1 << RBX_GRP_DDC) | (32'd1 << RBX_GRP_AGC) |
      (32'd1 << RBX_GRP_ACQ) | (32'd1 << RBX_GRP_CPLL) | (32'd1 << RBX_GRP_TCD);
  localparam int CPLL1 = GRPS + RBX_GRP_CPLL;
  localparam logic [12:0] PAGE1 = 13'h1000;
  localparam logic [12:0] POLICY = {1'b0, RBX_BLK_REF, 8'h00};
  logic [31:0] data;
  logic [31:0] rdata;
  logic [31:0] policy;
  bit err;
  int s;
  bnd_period = 0;

  apb_read(RBX_SYS_ID, data, err);
  if (data[RBX_ID_CHANNELS_LSB+:RBX_ID_CHANNELS_W] != CHANNELS)
    fail($sformatf("ID.CHANNELS %0d", data[RBX_ID_CHANNELS_LSB+:RBX_ID_CHANNELS_W]));

  // channel reset bits, set from the edge that ends the write
  write_expect(RBX_SYS_CHAN_RESET, 32'hFFFF_FFFF, 1'b0);
  #1;
  if (chan_reset !== 2'(CHAN_MASK)) fail("chan_reset not set by the write");
  read_expect(RBX_SYS_CHAN_RESET, CHAN_MASK, 1'b0);
  write_expect(RBX_SYS_CHAN_RESET, 32'd2, 1'b0);
  read_expect(RBX_SYS_CHAN_RESET, 32'd2 & CHAN_MASK, 1'b0);
  write_expect(RBX_SYS_CHAN_RESET, 32'd1, 1'b0);
  read_expect(RBX_SYS_CHAN_RESET, 32'd1, 1'b0);
  write_expect(RBX_SYS_CHAN_RESET, 32'd0, 1'b0);
  read_expect(RBX_SYS_CHAN_RESET, 32'd0, 1'b0);
  write_expect(RBX_SYS_CHAN_RESET + 13'h2, 32'd1, 1'b1);
  apb_xfer(1'b1, RBX_SYS_CHAN_RESET, 32'd1, 4'h7, rdata, err);
  if (!err) fail("CHAN_RESET written with a partial strobe");
  read_expect(RBX_SYS_CHAN_RESET, 32'd0, 1'b0);

  // rst_n leaves the bits alone, presetn clears them
  write_expect(RBX_SYS_CHAN_RESET, 32'd3, 1'b0);
  @(negedge clk);
  rst_n_pin = 1'b0;
  idle(4);
  @(negedge clk);
  rst_n_pin = 1'b1;
  idle(4);
  read_expect(RBX_SYS_CHAN_RESET, CHAN_MASK, 1'b0);
  @(negedge clk);
  presetn_pin = 1'b0;
  idle(3);
  if (chan_reset !== 2'b00) fail("chan_reset survived presetn");
  @(negedge clk);
  presetn_pin = 1'b1;
  idle(4);
  read_expect(RBX_SYS_CHAN_RESET, 32'd0, 1'b0);

  if (!DUAL) begin
    // With one channel every word of channel 1's page and of block 0xC is refused, channel 1's
    // events and REF_CHANGE set nothing and COMMIT bit 11 is ignored.
    write_expect(RBX_SYS_IRQ_EN, 32'hFFFF_FFFF, 1'b0);
    read_expect(RBX_SYS_IRQ_EN, FLAG0_MASK, 1'b0);
    evt1_rate = 2;
    for (int a = 0; a < 4096; a += 4) begin
      read_expect(PAGE1 | 13'(a), 32'd0, 1'b1);
      write_expect(PAGE1 | 13'(a), 32'hFFFF_FFFF, 1'b1);
    end
    for (int a = 0; a < 256; a += 4) begin
      read_expect({1'b0, RBX_BLK_REF, 8'(a)}, 32'd0, 1'b1);
      write_expect({1'b0, RBX_BLK_REF, 8'(a)}, 32'd0, 1'b1);
    end
    evt1_rate = 0;
    apb_xfer_hook(1'b0, RBX_SYS_ID, 32'd0, '0, 23'(1) << RBX_FLAG_REF_CHANGE, rdata, err);
    read_expect(RBX_SYS_FLAGS, 32'd0, 1'b0);
    if (irq !== 1'b0) fail("irq with one channel from channel 1 or REF_CHANGE");
    write_expect(RBX_SYS_COMMIT, 32'd1 << RBX_GRP_REF, 1'b0);
    read_expect(RBX_SYS_COMMIT, 32'd0, 1'b0);
    for (int g = GRPS; g < SLOTS; g++)
    if (pending[g] !== 1'b0) fail("a channel-1 group pending with one channel");
    return;
  end

  // channel 1's groups: legal words read back and commit through 0x1004
  for (int g = 0; g < GRPS; g++) begin
    s = GRPS + g;
    if (!present[s]) continue;
    commit_group(s, 1'b1);
    for (int k = 0; k < ncfg[s]; k++) read_expect(cfg_addr(s, k), m_shadow[s][k], 1'b0);
    for (int k = ncfg[s]; k < WORDS; k++) begin
      read_expect(cfg_addr(s, k), 32'd0, 1'b1);
      write_expect(cfg_addr(s, k), 32'd1, 1'b1);
    end
    for (int k = 0; k < WORDS; k++) begin
      write_expect(stat_addr(s, k), 32'd1, 1'b1);
      apb_read(stat_addr(s, k), rdata, err);
      if (err !== (k >= nstat[s])) fail($sformatf("channel 1 status word %0d of group %0d", k, g));
    end
    if (dut_committed[s][0] !== m_shadow[s][0]) fail($sformatf("channel 1 group %0d not committed", g));
  end

  // channel 1's COMMIT sets only its own receiver groups
  write_expect(PAGE1 | RBX_SYS_COMMIT, 32'hFFFF_FFFF, 1'b0);
  read_expect(PAGE1 | RBX_SYS_COMMIT, RX_GROUPS, 1'b0);
  read_expect(RBX_SYS_COMMIT, 32'd0, 1'b0);

  // a shadow write while pending is refused on channel 1 and accepted on channel 0
  data = m_shadow[GRPS+RBX_GRP_DDC][1];
  write_expect(cfg_addr(GRPS + RBX_GRP_DDC, 1), ~data, 1'b1);
  read_expect(cfg_addr(GRPS + RBX_GRP_DDC, 1), data, 1'b0);
  write_expect(cfg_addr(RBX_GRP_DDC, 1), ~data, 1'b0);
  bnd_period = 4;
  for (int g = 0; g < GRPS; g++) if (present[GRPS+g]) wait_not_pending(GRPS + g, 200);
  bnd_period = 0;

  // SETTLE below 16 on channel 1
  write_expect(cfg_addr(CPLL1, RBX_CPLL_W_HANDOVER), 32'd15, 1'b1);
  write_expect(cfg_addr(CPLL1, RBX_CPLL_W_HANDOVER), 32'hFFFF_FF00, 1'b1);
  write_expect(cfg_addr(CPLL1, RBX_CPLL_W_HANDOVER), 32'(RBX_CPLL_SETTLE_MIN), 1'b0);
  read_expect(cfg_addr(CPLL1, RBX_CPLL_W_HANDOVER), 32'(RBX_CPLL_SETTLE_MIN), 1'b0);

  // each COMMIT checks the K1 pair of its own page's carrier shadow
  write_expect(cfg_addr(CPLL1, 0), 32'd0, 1'b0);
  write_expect(cfg_addr(RBX_GRP_CPLL, 0), 32'd0, 1'b0);
  write_expect(cfg_addr(CPLL1, RBX_CPLL_W_WIDE_K1), k1_word(0, 16'h8000), 1'b0);
  write_expect(cfg_addr(CPLL1, RBX_CPLL_W_TRACK_K1), k1_word(17, 16'h8000), 1'b0);
  write_expect(cfg_addr(RBX_GRP_CPLL, RBX_CPLL_W_WIDE_K1), k1_word(4, 16'h1234), 1'b0);
  write_expect(cfg_addr(RBX_GRP_CPLL, RBX_CPLL_W_TRACK_K1), k1_word(4, 16'h1234), 1'b0);
  write_expect(PAGE1 | RBX_SYS_COMMIT, 32'd1 << RBX_GRP_CPLL, 1'b1);
  write_expect(PAGE1 | RBX_SYS_COMMIT, RX_GROUPS, 1'b1);
  read_expect(PAGE1 | RBX_SYS_COMMIT, 32'd0, 1'b0);
  write_expect(RBX_SYS_COMMIT, 32'd1 << RBX_GRP_CPLL, 1'b0);
  wait_not_pending(RBX_GRP_CPLL, 20);
  write_expect(cfg_addr(RBX_GRP_CPLL, RBX_CPLL_W_TRACK_K1), k1_word(17, 16'h8000), 1'b0);
  write_expect(cfg_addr(RBX_GRP_CPLL, RBX_CPLL_W_WIDE_K1), k1_word(0, 16'h8000), 1'b0);
  write_expect(cfg_addr(CPLL1, RBX_CPLL_W_TRACK_K1), k1_word(0, 16'h8000), 1'b0);
  write_expect(RBX_SYS_COMMIT, 32'd1 << RBX_GRP_CPLL, 1'b1);
  write_expect(PAGE1 | RBX_SYS_COMMIT, 32'd1 << RBX_GRP_CPLL, 1'b0);
  wait_not_pending(CPLL1, 20);
  if (dut_committed[CPLL1][RBX_CPLL_W_TRACK_K1] !== k1_word(0, 16'h8000))
    fail("channel 1's K1 pair not committed");
  write_expect(cfg_addr(RBX_GRP_CPLL, RBX_CPLL_W_TRACK_K1), k1_word(0, 16'h8000), 1'b0);

  // channel 1's COMMIT is refused while the core is in reset
  @(negedge clk);
  rst_n_pin = 1'b0;
  idle(3);
  write_expect(PAGE1 | RBX_SYS_COMMIT, RX_GROUPS, 1'b1);
  read_expect(PAGE1 | RBX_SYS_COMMIT, 32'd0, 1'b0);
  @(negedge clk);
  rst_n_pin = 1'b1;
  idle(4);

  // channel 1's flags: bits 0 to 13 only, with their own enables, and irq from either channel
  write_expect(PAGE1 | RBX_SYS_IRQ_EN, 32'hFFFF_FFFF, 1'b0);
  read_expect(PAGE1 | RBX_SYS_IRQ_EN, FLAG1_MASK, 1'b0);
  write_expect(RBX_SYS_IRQ_EN, 32'd0, 1'b0);
  for (int b = 0; b < RBX_FLAG_N; b++) begin
    pulse_evt1(23'(1) << b);
    #1;
    if (irq !== FLAG1_MASK[b]) fail($sformatf("irq %b after channel 1's event %0d", irq, b));
    read_expect(PAGE1 | RBX_SYS_FLAGS, (32'd1 << b) & FLAG1_MASK, 1'b0);
    read_expect(PAGE1 | RBX_SYS_IRQ_STATUS, (32'd1 << b) & FLAG1_MASK, 1'b0);
    read_expect(RBX_SYS_FLAGS, 32'd0, 1'b0);
    write_expect(PAGE1 | RBX_SYS_FLAGS, 32'hFFFF_FFFF, 1'b0);
    #1;
    if (irq !== 1'b0) fail("irq held after channel 1's flag was cleared");
  end
  write_expect(PAGE1 | RBX_SYS_IRQ_STATUS, 32'd0, 1'b1);

  // channel 0's events stay on channel 0, with REF_CHANGE at bit 22
  write_expect(PAGE1 | RBX_SYS_IRQ_EN, 32'd0, 1'b0);
  write_expect(RBX_SYS_IRQ_EN, 32'd1 << RBX_FLAG_REF_CHANGE, 1'b0);
  apb_xfer_hook(1'b0, RBX_SYS_ID, 32'd0, '0, 23'(1) << RBX_FLAG_REF_CHANGE, rdata, err);
  #1;
  if (irq !== 1'b1) fail("REF_CHANGE did not raise irq");
  read_expect(RBX_SYS_FLAGS, 32'd1 << RBX_FLAG_REF_CHANGE, 1'b0);
  read_expect(PAGE1 | RBX_SYS_FLAGS, 32'd0, 1'b0);
  write_expect(RBX_SYS_FLAGS, 32'd1 << RBX_FLAG_REF_CHANGE, 1'b0);
  pulse_evt1(23'(1) << RBX_FLAG_CPLL_LOCK);
  write_expect(PAGE1 | RBX_SYS_IRQ_EN, 32'd1 << RBX_FLAG_CPLL_LOCK, 1'b0);
  #1;
  if (irq !== 1'b1) fail("irq not raised by channel 1's enable");
  read_expect(RBX_SYS_IRQ_STATUS, 32'd0, 1'b0);
  write_expect(PAGE1 | RBX_SYS_FLAGS, 32'd1 << RBX_FLAG_CPLL_LOCK, 1'b0);

  // the reference policy: MODE 3 is refused and the old value kept
  policy = 32'd0;
  for (int m = 0; m < 4; m++) begin
    for (int p = 0; p < 2; p++) begin
      data = (32'(m) << RBX_REF_POLICY_MODE_LSB) | (32'(p) << RBX_REF_POLICY_PREF);
      write_expect(POLICY, data, m == 3);
      if (m != 3) policy = data;
      read_expect(POLICY, policy, 1'b0);
    end
  end
  write_expect(POLICY, 32'hFFFF_FFFE, 1'b0);
  write_expect(POLICY, 32'hFFFF_FFFF, 1'b1);
  read_expect(POLICY, 32'hFFFF_FFFE, 1'b0);
  write_expect(POLICY, 32'h0000_0012, 1'b0);
  for (int k = 0; k < WORDS; k++) begin
    write_expect(stat_addr(RBX_GRP_REF, k), 32'd0, 1'b1);
    apb_read(stat_addr(RBX_GRP_REF, k), rdata, err);
    if (err !== (k >= RBX_REF_NSTAT)) fail($sformatf("reference status word %0d", k));
    if (k > 0) begin
      read_expect(cfg_addr(RBX_GRP_REF, k), 32'd0, 1'b1);
      write_expect(cfg_addr(RBX_GRP_REF, k), 32'd0, 1'b1);
    end
  end
  write_expect(RBX_SYS_COMMIT, 32'd1 << RBX_GRP_REF, 1'b0);
  wait_not_pending(RBX_GRP_REF, 20);
  if (dut_committed[RBX_GRP_REF][0] !== 32'h0000_0012) fail("POLICY not committed");

  // every other word of channel 1's page is refused
  for (int a = 0; a < 4096; a += 4) begin
    if (page1_word_exists(12'(a))) continue;
    read_expect(PAGE1 | 13'(a), 32'd0, 1'b1);
    write_expect(PAGE1 | 13'(a), 32'd0, 1'b1);
  end

  // random traffic over both pages, with resets
  traffic_page1 = 1'b1;
  evt1_rate = 40;
  test_random(2500);
endtask

// Status reads around resets and holds. Each read's data, the unit's word and the reset nets
// are taken in the middle of its access phase, so the check is free of races with the edges.
localparam int STAT_HELD = 4;

task automatic stat_read_mid(input int s, input int k, output logic [31:0] rdata,
                             output logic [31:0] live, output bit held);
  #1;
  psel = 1'b1;
  penable = 1'b0;
  pwrite = 1'b0;
  paddr = stat_addr(s, k);
  pwdata = $urandom;
  pstrb = 4'h0;
  @(posedge clk);
  #1;
  penable = 1'b1;
  @(negedge clk);
  if (pready !== 1'b1 || pslverr !== 1'b0)
    fail($sformatf("status read %h: pready %b pslverr %b in its access phase", paddr, pready,
                   pslverr));
  rdata = prdata;
  live = unit_stat[s][k];
  held = stat_held(s);
  @(posedge clk);
  psel <= 1'b0;
  penable <= 1'b0;
endtask

task automatic stat_check(input string where, input int s, input int k, input bit exp_held,
                          input logic [31:0] rdata, input logic [31:0] live, input bit held);
  logic [31:0] expected = exp_held ? stat_reset[s][k] : live;
  if (live === stat_reset[s][k])
    fail($sformatf("%s: slot %0d status word %0d is driven at its reset value %h", where, s, k,
                   live));
  if (held !== exp_held)
    fail($sformatf("%s: the bench's reset nets have slot %0d %s, against the test's timing", where,
                   s, held ? "held" : "live"));
  if (rdata !== expected)
    fail($sformatf("%s: slot %0d status word %0d reads %h, expected the %s %h", where, s, k, rdata,
                   exp_held ? "reset value" : "live word", expected));
endtask

// A core reset (domain 0) or a hold of channel domain - 1 covers clocks 2 to STAT_HELD + 1,
// counted from the clock that starts at the call's first edge, and a read of slot s has its
// access phase in clock `at`.
task automatic stat_read_around(input int domain, input int s, input int k, input int at);
  logic [31:0] rdata;
  logic [31:0] live;
  bit held;
  bit exp_held;
  int owner = stat_domain(s);
  string where;
  @(posedge clk);
  fork
    begin
      repeat (at - 1) @(posedge clk);
      stat_read_mid(s, k, rdata, live, held);
    end
    if (domain == 0) begin
      @(negedge clk);
      rst_n_pin = 1'b0;
      repeat (STAT_HELD) @(negedge clk);
      rst_n_pin = 1'b1;
    end else begin
      repeat (2) @(negedge clk);
      hold_force[domain-1] = 1'b1;
      repeat (STAT_HELD) @(negedge clk);
      hold_force[domain-1] = 1'b0;
    end
  join

  // the channels leave a core reset one clock after the core
  if (domain == 0)
    exp_held = (at >= 2 && at <= STAT_HELD + 1) || (owner > 0 && at == STAT_HELD + 2);
  else exp_held = owner == domain && at >= 2 && at <= STAT_HELD + 1;
  where = $sformatf("%s, clock %0d", domain == 0 ? "core reset" :
                    $sformatf("hold of channel %0d", domain - 1), at);
  stat_check(where, s, k, exp_held, rdata, live, held);
  idle(3);
endtask

// A hold through CHAN_RESET, as the top has it: a read right after the write that sets the bit
// falls in the first held clock, and one right after the write that clears it in the first clock
// after the hold.
task automatic stat_read_chan_reset(input int c, input int s, input int k);
  logic [31:0] rdata;
  logic [31:0] live;
  bit held;
  write_expect(RBX_SYS_CHAN_RESET, 32'd1 << c, 1'b0);
  stat_read_mid(s, k, rdata, live, held);
  stat_check($sformatf("first clock of a CHAN_RESET hold of channel %0d", c), s, k,
             stat_domain(s) == c + 1, rdata, live, held);
  write_expect(RBX_SYS_CHAN_RESET, 32'd0, 1'b0);
  stat_read_mid(s, k, rdata, live, held);
  stat_check($sformatf("first clock after a CHAN_RESET hold of channel %0d", c), s, k, 1'b0,
             rdata, live, held);
  idle(2);
endtask

// the word with a non-zero reset value, if the group has one
function automatic int stat_reset_index(input int s);
  for (int k = 0; k < nstat[s]; k++) if (stat_reset[s][k] != '0) return k;
  return 0;
endfunction

// every group's status words around a core reset and each channel's hold
task automatic test_stat_live();
  int positions[5] = '{1, 2, STAT_HELD + 1, STAT_HELD + 2, STAT_HELD + 3};
  int k;
  int reads = 0;
  bnd_period = 4;
  for (int domain = 0; domain <= CHANNELS; domain++) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (!present[s]) continue;
      for (int n = 0; n < 2; n++) begin
        k = (n == 0) ? stat_reset_index(s) : $urandom_range(nstat[s] - 1);
        foreach (positions[p]) begin
          stat_read_around(domain, s, k, positions[p]);
          reads++;
        end
      end
    end
  end
  for (int c = 0; c < CHANNELS; c++) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (!present[s]) continue;
      stat_read_chan_reset(c, s, stat_reset_index(s));
      stat_read_chan_reset(c, s, $urandom_range(nstat[s] - 1));
      reads += 4;
    end
  end
  $display("%0d status reads around resets and holds", reads);
endtask

task automatic run_test(input string name);
  case (name)
    "regs_errors": begin
      watchdog = 60000;
      test_errors();
    end
    "regs_commit": begin
      watchdog = 60000;
      test_commit();
    end
    "regs_collide": begin
      watchdog = 20000;
      test_collide();
    end
    "regs_flags": begin
      watchdog = 20000;
      test_flags();
    end
    "regs_rst_core": begin
      watchdog = 20000;
      test_rst_core();
    end
    "regs_rst_apb": begin
      watchdog = 20000;
      test_rst_apb();
    end
    "regs_rst_both": begin
      watchdog = 20000;
      test_rst_both();
    end
    "regs_limits": begin
      watchdog = 200000;
      test_limits();
    end
    "regs_random": begin
      watchdog = 100000;
      test_random(8000);
    end
    "regs_transp": begin
      watchdog = 100000;
      if (BUILD != RBX_BUILD_TRANSP) fail("regs_transp needs the transparent build");
      test_errors();
      test_limits();
      test_random(3000);
    end
    "regs_cmdrx": begin
      watchdog = 100000;
      if (BUILD != RBX_BUILD_CMDRX) fail("regs_cmdrx needs the command-receiver build");
      test_errors();
      test_limits();
      test_random(3000);
    end
    "regs_channel1": begin
      watchdog = 100000;
      if (CHANNELS != 1) fail("regs_channel1 needs one channel");
      test_channel1();
    end
    "regs_channel1_dual": begin
      watchdog = 100000;
      if (CHANNELS != 2) fail("regs_channel1_dual needs two channels");
      test_channel1();
    end
    "regs_random_dual": begin
      watchdog = 100000;
      if (CHANNELS != 2) fail("regs_random_dual needs two channels");
      traffic_page1 = 1'b1;
      evt1_rate = 40;
      test_random(8000);
    end
    "regs_stat_live": begin
      watchdog = 40000;
      if (BUILD != RBX_BUILD_REGEN || CHANNELS != 1)
        fail("regs_stat_live needs the regenerative build with one channel");
      test_stat_live();
    end
    "regs_stat_live_dual": begin
      watchdog = 40000;
      if (CHANNELS != 2) fail("regs_stat_live_dual needs two channels");
      test_stat_live();
    end
    "regs_stat_live_transp": begin
      watchdog = 40000;
      if (BUILD != RBX_BUILD_TRANSP) fail("regs_stat_live_transp needs the transparent build");
      test_stat_live();
    end
    "regs_stat_live_cmdrx": begin
      watchdog = 40000;
      if (BUILD != RBX_BUILD_CMDRX) fail("regs_stat_live_cmdrx needs the command-receiver build");
      test_stat_live();
    end
    default: fail("unknown test");
  endcase
endtask
