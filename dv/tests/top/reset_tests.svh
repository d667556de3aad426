// reset_core, reset_apb, reset_commit_race: each reset alone under traffic
// reset_core 5.4e5 clocks, reset_apb 3.0e5, reset_commit_race 340.

localparam int QUIET_CLOCKS_MAX = 3 + RBX_DLMOD_LAT + 2;

// coherent downlink in lock, used as the traffic the resets cut into
task automatic bring_up_coherent(input real offset_hz, input int m, input int n);
  cpll_setup_t setup;
  longint unsigned lock_clocks;
  uplink_carrier(0.5, offset_hz, 0.0, 999.0);
  ddc_enable();
  setup = cpll_default(offset_hz + 100.0);
  cpll_write(setup);
  xnco_write(1'b1, 1'b1, m, n, 0.0);
  dlmod_write(1'b1, 0.9, 0.0, 1'b0, 0.0, 0.0, 0.0);
  commit((1 << RBX_GRP_DDC) | (1 << RBX_GRP_CPLL) | (1 << RBX_GRP_XNCO) | (1 << RBX_GRP_DLMOD),
         2000);
  wait_lock(900_000, lock_clocks);
  wait_clocks(16_000);
endtask

// reads in a loop until stopped; the reset lands in the middle of them
bit background_reads = 1'b0;
task automatic read_traffic();
  logic [31:0] data;
  bit err;
  while (background_reads) u_apb.read(u_ref.stat_addr(RBX_BLK_CPLL, RBX_CPLL_S_STATE), data, err);
endtask

task automatic test_reset_core();
  logic [31:0] data;
  logic [31:0] k1_new;
  bit err;
  set_watchdog(2_400_000);
  start_up();
  bring_up_coherent(80.0e3, 240, 221);

  // half-written groups: one new carrier coefficient and a new M alone
  k1_new = 32'h0003_1234;
  cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_TRACK_K1, k1_new);
  cfg_write(RBX_BLK_XNCO, RBX_XNCO_W_M, 32'd880);

  // rst_n alone while APB reads run
  background_reads = 1'b1;
  fork
    read_traffic();
  join_none
  wait_clocks(5);
  @(posedge clk);
  #(CLK_PERIOD_NS / 3.0);
  rst_n = 1'b0;
  u_ref.reset_core();
  wait_clocks(4);
  check(dac_data === '0, "dac_data zero in core reset");
  check(tc_tvalid === 1'b0 && tc_bit === 1'b0 && tc_clk === 1'b0 && tc_lock === 1'b0,
        "telecommand outputs low in core reset");
  check(pready === 1'b1, "APB ready in core reset");
  check(agc_gain === '0 && tm_clk === 1'b0, "agc_gain and tm_clk at reset values in core reset");
  background_reads = 1'b0;
  wait_clocks(40);
  u_apb.read(u_ref.stat_addr(RBX_BLK_CPLL, RBX_CPLL_S_STATE), data, err);
  check(!err && data[2:0] == RBX_CPLL_ST_IDLE && !data[RBX_CPLL_STATE_LOCK], $sformatf(
        "carrier status 0x%08h in core reset", data));
  // the turnaround NCO is disabled in reset, with its phase, and so its remainder, at zero
  u_apb.read(u_ref.stat_addr(RBX_BLK_XNCO, RBX_XNCO_S_STATE), data, err);
  check(!err && !data[RBX_XNCO_STATE_EN], $sformatf("turnaround state 0x%08h in core reset", data));
  u_apb.read(u_ref.stat_addr(RBX_BLK_XNCO, RBX_XNCO_S_REM), data, err);
  check(!err && data[RBX_XNCO_REM_ACC_LSB+:12] == '0, $sformatf(
        "turnaround remainder word 0x%08h in core reset", data));
  u_apb.read(RBX_SYS_ID, data, err);
  check(!err && data == u_ref.id_value(), "ID readable in core reset");
  u_apb.read(RBX_SYS_STATUS, data, err);
  check(!err && data[RBX_STATUS_CORE_RESET], "STATUS.CORE_RESET high in core reset");
  u_apb.write(RBX_SYS_COMMIT, 32'd1 << RBX_GRP_CPLL, err);
  check(err, "COMMIT write refused in core reset");
  u_apb.read(RBX_SYS_COMMIT, data, err);
  check(!err && data == '0, "nothing pending after a refused COMMIT");

  // release, with an access in the first cycle after it
  @(posedge clk);
  #(CLK_PERIOD_NS / 3.0);
  rst_n = 1'b1;
  u_apb.read(u_ref.cfg_addr(RBX_BLK_CPLL, RBX_CPLL_W_TRACK_K1), data, err);
  check(!err && data == k1_new, "shadow kept through core reset");
  check(u_apb.last_wait_states == 0, "no wait state in the first cycle after core reset");
  u_apb.read(RBX_SYS_COMMIT, data, err);
  check(!err && data[RBX_GRP_N-1:0] == '0, "nothing pending after core reset");

  // the units run the committed set, not the half-written shadow
  wait_clocks(8);
  check(u_dut.xnco_m == 12'd240 && u_dut.xnco_n == 12'd221, $sformatf(
        "active M/N %0d/%0d after core reset", u_dut.xnco_m, u_dut.xnco_n));
  begin
    longint unsigned lock_clocks;
    wait_lock(900_000, lock_clocks);
    $display("relock after core reset in %0d clocks", lock_clocks);
  end
  wait_clocks(4_000);
  check(u_dut.xnco_exact === 1'b1, "exact turnaround again after core reset");
  check(u_dut.xnco_m == 12'd240, "M still the committed value");
  check(u_dac.amplitude > 1000.0, "downlink back after core reset");

  // COMMIT with its access phase in the last clock of a core reset (refused)
  // and in the reload clock (accepted). The pin is released a third of a
  // period after edge 0, sampled at edge 1, and the domain leaves reset at
  // edge 2, so the reload clock runs from edge 2 to edge 3.
  for (int late = 0; late < 2; late++) begin
    bit refused;
    @(posedge clk);
    #(CLK_PERIOD_NS / 3.0);
    rst_n = 1'b0;
    u_ref.reset_core();
    wait_clocks(8);
    if (late == 0) begin
      @(posedge clk);
      #(CLK_PERIOD_NS / 3.0);
      fork
        u_apb.write(RBX_SYS_COMMIT, 32'd1 << RBX_GRP_DLMOD, refused);
        begin
          @(posedge clk);
          #(CLK_PERIOD_NS / 3.0);
          rst_n = 1'b1;
        end
      join
      check(refused, "COMMIT in the last clock of a core reset refused");
    end else begin
      @(posedge clk);
      #(CLK_PERIOD_NS / 3.0);
      rst_n = 1'b1;
      u_apb.write(RBX_SYS_COMMIT, 32'd1 << RBX_GRP_DLMOD, refused);
      check(!refused, "COMMIT in the reload clock accepted");
    end
    wait_clocks(4);
    u_apb.read(RBX_SYS_COMMIT, data, err);
    check(!err && data[RBX_GRP_N-1:0] == '0, "no commit left pending");
  end
endtask

task automatic test_reset_apb();
  logic [31:0] data;
  bit err;
  longint unsigned quiet_from;
  longint unsigned last_active;
  set_watchdog(1_400_000);
  start_up();
  bring_up_coherent(-120.0e3, 880, 749);
  check(u_dac.amplitude > 1000.0, "downlink on before the APB reset");
  reg_write(RBX_SYS_SCRATCH, 32'h1234_5678);
  reg_write(RBX_SYS_IRQ_EN, 32'd1 << RBX_FLAG_CPLL_LOCK);
  wait_clocks(2);
  check(irq === 1'b1, "irq from the lock flag before the APB reset");

  // presetn alone: the core keeps running on its active copies
  @(posedge clk);
  #(CLK_PERIOD_NS / 3.0);
  presetn = 1'b0;
  u_ref.reset_registers();
  wait_clocks(3);
  check(pready === 1'b0, "pready low in register reset");
  check(irq === 1'b0, "irq low in register reset");
  check(prdata === '0 && pslverr === 1'b0, "prdata and pslverr zero in register reset");
  check(dac_data !== '0 && u_dut.cpll_lock === 1'b1, "core running in register reset");

  // A read that waits in its access phase through the reset completes in
  // the first clock after it with the reset value. The downlink goes quiet
  // once the reload has reached rbx_dlmod: two synchronizer clocks, the
  // reload clock and the modulator latency.
  fork
    begin
      logic [31:0] held;
      bit held_err;
      u_apb.read(RBX_SYS_SCRATCH, held, held_err);
      check(!held_err && held == '0, $sformatf("read held over the reset returns 0x%08h", held));
    end
    begin
      wait_clocks(20);
      check(dac_data !== '0, "dac_data running in register reset");
      @(posedge clk);
      #(CLK_PERIOD_NS / 3.0);
      presetn = 1'b1;
      quiet_from = cycle;
      last_active = cycle;
      for (int k = 0; k < 4 * QUIET_CLOCKS_MAX; k++) begin
        @(negedge clk);
        if (dac_data !== '0) last_active = cycle;
      end
    end
  join
  $display("dac_data last non-zero %0d clocks after the presetn release", last_active - quiet_from);
  check(last_active - quiet_from <= longint'(QUIET_CLOCKS_MAX), $sformatf(
        "dac_data quiet %0d clocks after presetn, limit %0d",
        last_active - quiet_from,
        QUIET_CLOCKS_MAX
        ));
  check(agc_gain === '0 && tm_clk === 1'b0, "agc_gain and tm_clk at the reset configuration");

  // every unit idle from then on
  for (int k = 0; k < 20_000; k++) begin
    @(posedge clk);
    if (dac_data !== '0 || u_dut.cpll_lock === 1'b1 || u_dut.xnco_exact === 1'b1) begin
      check(1'b0, "a unit active after register reset");
      break;
    end
  end
  u_apb.read(u_ref.stat_addr(RBX_BLK_CPLL, RBX_CPLL_S_STATE), data, err);
  check(!err && data[2:0] == RBX_CPLL_ST_IDLE, "carrier sequencer idle after register reset");
  u_apb.read(u_ref.stat_addr(RBX_BLK_DLMOD, RBX_DLMOD_S_STATE), data, err);
  check(!err && !data[RBX_DLMOD_STATE_EN], "modulator disabled after register reset");
  u_apb.read(u_ref.cfg_addr(RBX_BLK_XNCO, RBX_XNCO_W_M), data, err);
  check(!err && data == RBX_XNCO_M_RESET, $sformatf("M shadow 0x%08h after register reset", data));
  u_apb.read(u_ref.cfg_addr(RBX_BLK_CPLL, RBX_CPLL_W_CTRL), data, err);
  check(!err && data == '0, "carrier CTRL at reset value");
  u_apb.read(RBX_SYS_IRQ_EN, data, err);
  check(!err && data == '0, "IRQ_EN at reset value");

  // access in the first clock after a second release
  @(posedge clk);
  #(CLK_PERIOD_NS / 3.0);
  presetn = 1'b0;
  wait_clocks(6);
  @(posedge clk);
  #(CLK_PERIOD_NS / 3.0);
  presetn = 1'b1;
  u_apb.read(RBX_SYS_ID, data, err);
  check(!err && data == u_ref.id_value(), $sformatf("ID 0x%08h right after register reset", data));
  check(u_apb.last_wait_states == 0, "no wait state in the first clock after register reset");
endtask

// Commit of M and N to an idle turnaround NCO, cut by a reset a few ps
// before each of the edges around the acknowledge.
task automatic test_reset_commit_race();
  int old_m;
  int old_n;
  int new_m;
  int new_n;
  logic [31:0] data;
  bit err;
  set_watchdog(60_000);
  start_up();
  old_m = 240;
  old_n = 221;
  for (int pass = 0; pass < 12; pass++) begin
    int edge_index;
    bit use_presetn;
    bit refused;
    edge_index = pass % 6 - 1;
    use_presetn = (pass >= 6);
    new_m = (old_m == 880) ? 3599 : 880;
    new_n = (old_n == 749) ? 3344 : 749;
    cfg_write(RBX_BLK_XNCO, RBX_XNCO_W_M, 32'(new_m));
    cfg_write(RBX_BLK_XNCO, RBX_XNCO_W_N, 32'(new_n));
    fork
      u_apb.write(RBX_SYS_COMMIT, 32'd1 << RBX_GRP_XNCO, refused);
      begin
        // edge 0 ends the access phase of the COMMIT write, edge -1 its
        // setup phase
        do @(negedge clk); while (!(psel && !penable && pwrite && paddr == RBX_SYS_COMMIT));
        #(1.5 * CLK_PERIOD_NS + edge_index * CLK_PERIOD_NS - 0.003);
        if (use_presetn) presetn = 1'b0;
        else rst_n = 1'b0;
      end
    join
    wait_clocks(6);
    rst_n   = 1'b1;
    presetn = 1'b1;
    wait_clocks(8);
    if (use_presetn) begin
      check(u_dut.xnco_m == 12'(RBX_XNCO_M_RESET) && u_dut.xnco_n == 12'(RBX_XNCO_N_RESET),
            $sformatf(
            "presetn race %0d: M/N %0d/%0d, expected the reset pair",
            edge_index,
            u_dut.xnco_m,
            u_dut.xnco_n
            ));
      old_m = RBX_XNCO_M_RESET;
      old_n = RBX_XNCO_N_RESET;
      u_ref.reset_registers();
    end else begin
      bit is_old;
      bit is_new;
      is_old = u_dut.xnco_m == 12'(old_m) && u_dut.xnco_n == 12'(old_n);
      is_new = u_dut.xnco_m == 12'(new_m) && u_dut.xnco_n == 12'(new_n);
      if (refused) check(is_old, "a refused COMMIT leaves the old set");
      check(is_old || is_new, $sformatf(
            "rst_n race %0d: M/N %0d/%0d, neither %0d/%0d nor %0d/%0d",
            edge_index,
            u_dut.xnco_m,
            u_dut.xnco_n,
            old_m,
            old_n,
            new_m,
            new_n
            ));
      $display("rst_n 3 ps before edge %0d: COMMIT %s, %s set", edge_index,
               refused ? "refused" : "accepted", is_new ? "new" : "old");
      if (is_new) begin
        old_m = new_m;
        old_n = new_n;
      end
      u_ref.reset_core();
    end
    u_apb.read(RBX_SYS_COMMIT, data, err);
    check(!err && data[RBX_GRP_N-1:0] == '0, "commit cancelled or taken, not pending");
  end
endtask
