// xnco_switch_status: the turnaround STATE word across commits of the fixed policy, with both
// carrier loops making a word every 64 clocks on clocks of their own (0.27e6 clocks)

localparam int XS_ENABLE_GAP = 300;
localparam int XS_DECISION_AFTER_WORD = 8;
localparam int XS_SWITCHES = 6;
localparam int XS_SWEEP_READS = 70;
localparam int XS_SETTLE_CLOCKS = 400;

// The switch clock of a policy commit is two clocks after its access phase: the group takes the
// commit in the decision clock that follows and the reference changes on the edge that ends it.
always @(negedge clk) begin
  if (xs_watch && psel === 1'b1 && penable === 1'b1 && pwrite === 1'b1 &&
      paddr == 13'(RBX_SYS_COMMIT) && pwdata[RBX_GRP_REF])
    xs_switches.push_back(longint'(cycle) + 2);
end

// clock of the next word of the active reference, seen between edges
task automatic xs_next_word(output longint clock);
  longint start;
  start = longint'(cycle);
  do
    @(negedge clk);
  while (u_dut.cpll_freq_new !== 1'b1 && longint'(cycle) - start < 4 * XS_WORD_CLOCKS);
  if (u_dut.cpll_freq_new !== 1'b1) fail("no carrier word of the reference within four words");
  clock = longint'(cycle);
endtask

// A COMMIT posted between the edges of clock c has its access phase in c + 2, so one posted five
// clocks after the old reference's word puts the decision clock eight clocks after it. The read
// chained to it has its access phase in the switch clock.
task automatic xs_timed_switch(input logic [1:0] mode, input int idle);
  longint word;
  logic [RBX_APB_AW-1:0] state_addr;
  logic [31:0] data;
  bit err;
  bit read_err;
  switch_policy_write(mode, 1'b0);
  xs_next_word(word);
  while (longint'(cycle) < word + XS_DECISION_AFTER_WORD - 3) @(negedge clk);
  state_addr = u_ref.stat_addr(RBX_BLK_XNCO, RBX_XNCO_S_STATE);
  u_apb.write_then_read(RBX_SYS_COMMIT, 32'd1 << RBX_GRP_REF, state_addr, err, data, read_err);
  if (err || read_err) fail("PSLVERR on the policy commit or the STATE read after it");
  u_ref.commits_taken(1 << RBX_GRP_REF);
  repeat (idle) @(posedge clk);
  xs_read_state(XS_SWEEP_READS);
  check(switch_ref_sel() == mode[0], $sformatf("reference on channel %0d", mode[0]));
  wait_clocks(XS_SETTLE_CLOCKS);
endtask

task automatic xs_word_phase(output int phase);
  longint clock;
  xs_next_word(clock);
  phase = int'(clock % XS_WORD_CLOCKS);
endtask

task automatic test_xnco_switch_status();
  int phase0;
  int phase1;
  int checked;
  int commits;
  int gap;
  set_watchdog(1_500_000);
  start_up();
  uplink_carrier(0.5, XS_OFFSET_HZ, 0.0, 80.0);

  ddc_enable();
  cpll_write(xs_cpll_setup());
  xnco_write(1'b1, 1'b1, 240, 221, 0.0);
  commit((1 << RBX_GRP_DDC) | (1 << RBX_GRP_CPLL) | (1 << RBX_GRP_XNCO), 2000);
  wait_clocks(XS_ENABLE_GAP);
  rx_page = 1'b1;
  ddc_enable();
  cpll_write(xs_cpll_setup());
  commit((1 << RBX_GRP_DDC) | (1 << RBX_GRP_CPLL), 2000);
  rx_page = 1'b0;
  switch_wait_locks(1'b1, 1'b1, 900_000, "start");

  // the words of each channel, seen while it is the reference
  xs_word_phase(phase0);
  switch_policy_commit(RBX_REF_MODE_CH1, 1'b0);
  wait_clocks(XS_SETTLE_CLOCKS);
  xs_word_phase(phase1);
  gap = (phase0 - phase1 + XS_WORD_CLOCKS) % XS_WORD_CLOCKS;
  $display("channel 0's words %0d clocks after channel 1's", gap);
  check(gap != 0, "the two channels' words on different clocks");

  // Switches to channel 0 and back, each read from its switch clock on, in three phases of the
  // three-clock read
  xs_watch_start();
  wait_clocks(XS_WORD_CLOCKS + 8);
  for (int s = 0; s < XS_SWITCHES; s++)
    xs_timed_switch(s % 2 == 0 ? RBX_REF_MODE_CH0 : RBX_REF_MODE_CH1, s % 3);
  xs_watch = 1'b0;
  commits  = xs_switches.size();
  check(commits == XS_SWITCHES, $sformatf("%0d policy commits seen", commits));
  xs_check_reads("switches of the fixed policy", checked);
  check(checked >= XS_SWITCHES * XS_SWEEP_READS, $sformatf("%0d reads checked", checked));
endtask
