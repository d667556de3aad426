// review_commit_disable: a commit that clears EN, or goes to a disabled unit, is taken on the
// clock after the request even when the unit's own boundary is far away
// About 2.2e6 clocks.

localparam int DISABLE_AGC_WINDOW = 15;
localparam longint unsigned DISABLE_CPLL_DUMP_CLOCKS = (64'd1 << 13) * 8;
localparam longint unsigned DISABLE_AGC_WINDOW_CLOCKS = (64'd1 << DISABLE_AGC_WINDOW) * 8;
localparam longint unsigned DISABLE_ACQ_SEARCH_CLOCKS = 16 * ACQ_BLOCK_CLOCKS + ACQ_RESULT_CLOCKS;

// A write and a read with no idle clock between them, which the BFM cannot issue. The bus is
// forced to these mirrors, changed on falling edges so that the design samples stable values,
// and then released to the BFM.
logic [12:0] burst_paddr;
logic burst_pwrite;
logic [31:0] burst_pwdata;
logic [3:0] burst_pstrb;
logic burst_psel;
logic burst_penable;

task automatic apb_write_then_read(input logic [12:0] write_addr, input logic [31:0] write_data,
                                   input logic [12:0] read_addr, output logic [31:0] read_data,
                                   output bit write_err, output bit read_err);
  @(negedge clk);
  burst_paddr = write_addr;
  burst_pwrite = 1'b1;
  burst_pwdata = write_data;
  burst_pstrb = 4'hF;
  burst_psel = 1'b1;
  burst_penable = 1'b0;
  force paddr = burst_paddr;
  force pwrite = burst_pwrite;
  force pwdata = burst_pwdata;
  force pstrb = burst_pstrb;
  force psel = burst_psel;
  force penable = burst_penable;
  @(negedge clk);
  burst_penable = 1'b1;
  #(CLK_PERIOD_NS / 4.0);
  check(pready === 1'b1, "pready in the access phase of the write");
  write_err = (pslverr === 1'b1);
  @(negedge clk);
  burst_paddr   = read_addr;
  burst_pwrite  = 1'b0;
  burst_pwdata  = '0;
  burst_pstrb   = '0;
  burst_penable = 1'b0;
  @(negedge clk);
  burst_penable = 1'b1;
  #(CLK_PERIOD_NS / 4.0);
  check(pready === 1'b1, "pready in the access phase of the read");
  read_data = prdata;
  read_err  = (pslverr === 1'b1);
  @(negedge clk);
  // A released variable keeps its forced value until the BFM assigns it again, so idle the bus first.
  burst_psel = 1'b0;
  burst_penable = 1'b0;
  #0;
  release paddr;
  release pwrite;
  release pwdata;
  release pstrb;
  release psel;
  release penable;
endtask

// commit one group and read COMMIT in the very next transfer
task automatic commit_and_peek(input int group, output bit pending);
  logic [31:0] data;
  bit write_err;
  bit read_err;
  apb_write_then_read(RBX_SYS_COMMIT, 32'd1 << group, RBX_SYS_COMMIT, data, write_err, read_err);
  check(!write_err && !read_err, $sformatf("COMMIT write or read of group %0d refused", group));
  u_ref.write_update(RBX_SYS_COMMIT, 32'd1 << group);
  pending = data[group];
endtask

task automatic expect_taken_next_clock(input int group, input logic [3:0] block, input string what);
  bit pending;
  commit_and_peek(group, pending);
  check(!pending, $sformatf("%s: group %0d still pending two clocks after the request", what, group
        ));
  if (!pending) u_ref.commit_taken(block);
endtask

// a commit the unit must hold until its boundary
task automatic expect_held(input int group, input logic [3:0] block,
                           input longint unsigned boundary_clocks, input string what);
  bit pending;
  logic [31:0] data;
  longint unsigned start;
  start = cycle;
  commit_and_peek(group, pending);
  check(pending, $sformatf("%s: group %0d taken at once although its boundary is far", what, group
        ));
  do begin
    reg_read(RBX_SYS_COMMIT, data);
    if (cycle - start > boundary_clocks + 200) break;
  end while (data[group]);
  $display("%s: taken %0d clocks after the request (boundary every %0d clocks)", what,
           cycle - start, boundary_clocks);
  check(!data[group], $sformatf("%s: still pending after %0d clocks", what, cycle - start));
  u_ref.commit_taken(block);
endtask

task automatic agc_write_frozen(input bit enable, input int initial_word, input int shift);
  cfg_write(RBX_BLK_AGC, RBX_AGC_W_LOOP,
            (32'(DISABLE_AGC_WINDOW) << RBX_AGC_LOOP_WINDOW_LSB) |
            (32'(shift) << RBX_AGC_LOOP_SHIFT_LSB));
  cfg_write(RBX_BLK_AGC, RBX_AGC_W_SETPOINT, 32'h0000_6000);
  cfg_write(RBX_BLK_AGC, RBX_AGC_W_STEP, 32'h0000_0400);
  cfg_write(RBX_BLK_AGC, RBX_AGC_W_INIT, 32'(initial_word));
  cfg_write(RBX_BLK_AGC, RBX_AGC_W_DELAY, 32'd16);
  cfg_write(RBX_BLK_AGC, RBX_AGC_W_CTRL,
            (32'(enable) << RBX_AGC_CTRL_EN) | (32'd1 << RBX_AGC_CTRL_FREEZE));
endtask

task automatic test_review_commit_disable();
  cpll_setup_t setup;
  acq_status_t s;
  logic [31:0] word;
  logic [31:0] flags;
  longint unsigned search_start;
  int state;
  bit track_set;
  int d;
  set_watchdog(2_800_000);
  start_up();
  uplink_carrier(0.1, 50.0e3, 0.0, ACQ_UPLINK_CN0);

  // every unit starts disabled, so each enabling commit is taken at once
  ddc_enable();
  expect_taken_next_clock(RBX_GRP_DDC, RBX_BLK_DDC, "DDC enable");
  acq_write(1'b1, 1'b0, 16, 2.65);
  expect_taken_next_clock(RBX_GRP_ACQ, RBX_BLK_ACQ, "ACQ enable");
  search_start = cycle;
  setup = cpll_default(50.0e3);
  setup.wide_d = 13;
  setup.track_d = 13;
  cpll_write(setup);
  expect_taken_next_clock(RBX_GRP_CPLL, RBX_BLK_CPLL, "CPLL enable");
  agc_write_frozen(1'b1, 16, 2);
  expect_taken_next_clock(RBX_GRP_AGC, RBX_BLK_AGC, "AGC enable");

  // running units hold a plain commit until their boundary
  wait_clocks(200_000);
  cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_AMP_FLOOR, 32'(setup.amp_floor + 256));
  expect_held(RBX_GRP_CPLL, RBX_BLK_CPLL, DISABLE_CPLL_DUMP_CLOCKS, "CPLL commit at d = 13");
  agc_write_frozen(1'b1, 16, 3);
  expect_held(RBX_GRP_AGC, RBX_BLK_AGC, DISABLE_AGC_WINDOW_CLOCKS, "AGC commit, 2^15 window");
  acq_read_status(s);
  check(s.state == int'(RBX_ACQ_ST_SEARCH) && s.blocks < 16, $sformatf(
        "ACQ searching (state %0d, %0d blocks) before its disable", s.state, s.blocks));
  cpll_read_state(state, track_set, d);
  check(state != int'(RBX_CPLL_ST_IDLE) && d == 13, $sformatf("CPLL running at d = %0d", d));

  // commits that clear EN
  cfg_write(RBX_BLK_ACQ, RBX_ACQ_W_CTRL, 32'd0);
  expect_taken_next_clock(RBX_GRP_ACQ, RBX_BLK_ACQ, "ACQ disable mid-search");
  cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_CTRL, 32'd0);
  expect_taken_next_clock(RBX_GRP_CPLL, RBX_BLK_CPLL, "CPLL disable mid-dump");
  agc_write_frozen(1'b0, 17, 3);
  expect_taken_next_clock(RBX_GRP_AGC, RBX_BLK_AGC, "AGC disable mid-window");
  wait_clocks(32);
  acq_read_status(s);
  check(s.state == int'(RBX_ACQ_ST_IDLE), $sformatf("ACQ state %0d after its disable", s.state));
  cpll_read_state(state, track_set, d);
  check(state == int'(RBX_CPLL_ST_IDLE), $sformatf("CPLL state %0d after its disable", state));
  stat_read(RBX_BLK_AGC, RBX_AGC_S_STATE, word);
  check(!word[RBX_AGC_STATE_RUN], "AGC loop stopped after its disable");
  check(agc_gain == 8'd17, $sformatf("agc_gain %0d after the disable, INIT 17", agc_gain));

  // commits to disabled units
  cfg_write(RBX_BLK_ACQ, RBX_ACQ_W_THRESH, 32'h0000_0D9F);
  expect_taken_next_clock(RBX_GRP_ACQ, RBX_BLK_ACQ, "ACQ commit while disabled");
  cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_PRESET_LO, 32'h0001_0000);
  expect_taken_next_clock(RBX_GRP_CPLL, RBX_BLK_CPLL, "CPLL commit while disabled");
  agc_write_frozen(1'b0, 18, 3);
  expect_taken_next_clock(RBX_GRP_AGC, RBX_BLK_AGC, "AGC commit while disabled");
  cfg_write(RBX_BLK_XNCO, RBX_XNCO_W_M, 32'd880);
  cfg_write(RBX_BLK_XNCO, RBX_XNCO_W_N, 32'd749);
  expect_taken_next_clock(RBX_GRP_XNCO, RBX_BLK_XNCO, "XNCO commit while disabled");
  cfg_write(RBX_BLK_DLMOD, RBX_DLMOD_W_AMPLITUDE, 32'd4000);
  expect_taken_next_clock(RBX_GRP_DLMOD, RBX_BLK_DLMOD, "DLMOD commit while disabled");
  wait_clocks(32);
  check(agc_gain == 8'd18, $sformatf("agc_gain %0d after a commit while disabled, INIT 18", agc_gain
        ));
  check(u_dut.xnco_m == 12'd880 && u_dut.xnco_n == 12'd749, $sformatf(
        "XNCO M/N %0d/%0d after a commit while disabled", u_dut.xnco_m, u_dut.xnco_n));

  // the stopped search never reports
  clear_flags();
  while (cycle - search_start < DISABLE_ACQ_SEARCH_CLOCKS + 40_000) wait_clocks(10_000);
  read_flags(flags);
  check(!flags[RBX_FLAG_ACQ_DONE] && !flags[RBX_FLAG_ACQ_FAIL], $sformatf(
        "FLAGS 0x%08h: no result from the stopped search", flags));
endtask
