// rbx_racq bins from a preloaded fold RAM: unused components, a length commit, a load raced by a length change
module tb_racq_bins;

  // verilator lint_off UNUSEDPARAM
  `include "rbx_rdll_regs.vh"
  `include "rbx_racq_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer NCFG = RBX_RDLL_NCFG;
  localparam integer NSTAT = RBX_RDLL_NSTAT;
  localparam integer RNCFG = RBX_RACQ_NCFG;
  localparam integer RNSTAT = RBX_RACQ_NSTAT;
  localparam integer LOCK_LIMIT = 900000;
  localparam integer WATCHDOG = 3000000;
  localparam integer WINDOW = 2048;
  localparam integer SHIFT = 3;
  localparam integer TRACK_WINDOWS = 6;
  localparam real AMPLITUDE = 8000.0;
  localparam real RATE = 2.0e6;

  `include "rdll_signal.svh"

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #5 clk = ~clk;

  longint tick = 0;
  always @(posedge clk) begin
    tick <= tick + 1;
    if (tick > WATCHDOG) begin
      $display("TEST FAILED: racq_bins: watchdog after %0d clocks", WATCHDOG);
      $fatal(1, "watchdog");
    end
  end

  // register file stand-ins
  reg [32*NCFG-1:0] cfg_shadow = '0;
  reg [32*NCFG-1:0] cfg_committed = '0;
  reg cfg_pending = 1'b0;
  reg rdll_reload = 1'b0;
  reg [32*RNCFG-1:0] racq_committed = '0;
  reg racq_reload = 1'b0;
  wire cfg_ack;
  wire racq_cfg_ack;
  wire [32*NSTAT-1:0] stat_data;
  wire [32*RNSTAT-1:0] racq_stat;

  reg wo_valid = 1'b0;
  reg [15:0] wo_q = '0;

  wire racq_load;
  wire [35:0] racq_phase;
  wire racq_done;
  wire racq_ok;
  wire evt_done;
  wire evt_fail;
  wire racq_evt_sat;
  wire [39:0] rdll_code_phase;
  wire [39:0] rdll_code_freq;
  wire rdll_chip_end;
  wire rdll_chip;
  wire rdll_chip_next;
  wire [35:0] rdll_comp_phase;
  wire [47:0] rdll_chip_count;
  wire rdll_fold_valid;
  wire [23:0] rdll_fold_q;
  wire [35:0] rdll_fold_phase;
  wire [41:0] rdll_comp_len;
  wire [383:0] rdll_comp_seq;
  wire [2:0] rdll_rclk_sel;
  wire rdll_code_lock;
  wire [1:0] rdll_state;
  wire evt_lock;
  wire evt_loss;
  wire evt_sat;

  rbx_rdll #(
      .NCFG (NCFG),
      .NSTAT(NSTAT)
  ) u_rdll (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_shadow(cfg_shadow),
      .cfg_committed(cfg_committed),
      .cfg_reload(rdll_reload),
      .cfg_pending(cfg_pending),
      .cfg_ack(cfg_ack),
      .stat_data(stat_data),
      .wo_valid(wo_valid),
      .wo_i(16'd0),
      .wo_q(wo_q),
      .cpll_freq(40'd0),
      .cpll_lock(1'b1),
      .racq_load(racq_load),
      .racq_phase(racq_phase),
      .racq_done(racq_done),
      .racq_ok(racq_ok),
      .rdll_code_phase(rdll_code_phase),
      .rdll_code_freq(rdll_code_freq),
      .rdll_chip_end(rdll_chip_end),
      .rdll_chip(rdll_chip),
      .rdll_chip_next(rdll_chip_next),
      .rdll_comp_phase(rdll_comp_phase),
      .rdll_chip_count(rdll_chip_count),
      .rdll_fold_valid(rdll_fold_valid),
      .rdll_fold_q(rdll_fold_q),
      .rdll_fold_phase(rdll_fold_phase),
      .rdll_comp_len(rdll_comp_len),
      .rdll_comp_seq(rdll_comp_seq),
      .rdll_rclk_sel(rdll_rclk_sel),
      .rdll_code_lock(rdll_code_lock),
      .rdll_state(rdll_state),
      .evt_lock(evt_lock),
      .evt_loss(evt_loss),
      .evt_sat(evt_sat)
  );

  rbx_racq #(
      .NCFG (RNCFG),
      .NSTAT(RNSTAT)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_shadow(racq_committed),
      .cfg_committed(racq_committed),
      .cfg_reload(racq_reload),
      .cfg_pending(1'b0),
      .cfg_ack(racq_cfg_ack),
      .stat_data(racq_stat),
      .rdll_fold_valid(rdll_fold_valid),
      .rdll_fold_q(rdll_fold_q),
      .rdll_fold_phase(rdll_fold_phase),
      .rdll_state(rdll_state),
      .rdll_chip_end(rdll_chip_end),
      .rdll_comp_phase(rdll_comp_phase),
      .rdll_comp_len(rdll_comp_len),
      .rdll_comp_seq(rdll_comp_seq),
      .rdll_rclk_sel(rdll_rclk_sel),
      .racq_load(racq_load),
      .racq_phase(racq_phase),
      .racq_done(racq_done),
      .racq_ok(racq_ok),
      .evt_done(evt_done),
      .evt_fail(evt_fail),
      .evt_sat(racq_evt_sat)
  );

  // uplink model
  real rc = RATE;
  real theta0 = 0.0;
  longint start_tick = 0;
  bit signal_on = 1'b0;
  real sample_theta = 0.0;
  real sample_value;
  real diff;

  function automatic real theta_at(input longint t);
    theta_at = theta0 + rc * (t - start_tick) / SIG_CLOCK;
  endfunction

  function automatic real replica_at(input longint count, input reg [39:0] phase);
    replica_at = count + phase / 1099511627776.0;
  endfunction

  always @(posedge clk) begin
    if (signal_on && ((tick + 1 - start_tick) % 8 == 0)) begin
      wo_valid <= 1'b1;
      sample_theta = theta_at(tick + 1);
      sample_value = AMPLITUDE * sig_value(sample_theta, rc, 1'b1);
      if (sample_value > 32767.0) sample_value = 32767.0;
      if (sample_value < -32768.0) sample_value = -32768.0;
      wo_q <= 16'($rtoi($floor(sample_value + 0.5)));
    end else begin
      wo_valid <= 1'b0;
    end
  end

  // commit handshake of the DLL words as the register file does it
  always @(posedge clk) begin
    if (cfg_ack) begin
      cfg_committed <= cfg_shadow;
      cfg_pending   <= 1'b0;
    end
  end

  // events
  integer n_fail = 0;
  integer n_load = 0;
  integer n_loss = 0;
  integer n_track_ok = 0;
  integer n_sat = 0;
  integer failures = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (evt_fail) n_fail++;
      if (racq_load) n_load++;
      if (evt_loss) n_loss++;
      if (racq_done && racq_ok && rdll_state == RBX_RDLL_ST_TRACK) n_track_ok++;
      if (racq_evt_sat) begin
        if (n_sat == 0) $display("%0d: fold bin saturated", tick);
        n_sat++;
      end
    end
  end

  task automatic clear_counts;
    n_fail = 0;
    n_load = 0;
    n_loss = 0;
    n_track_ok = 0;
    n_sat = 0;
  endtask

  // Fold RAM scoreboard. A component of length 0 or 1 is never written. In every window the first
  // write of a bin must hold the chip integral alone, every bin read for the correlation must have
  // been written in that window, and a bin of length L holds at most WINDOW / L chips, rounded up.
  localparam integer BINS = 64 * RBX_RDLL_NCOMP;
  bit bin_written[0:BINS-1];
  integer bin_writes[0:BINS-1];
  integer board_errors = 0;
  integer board_reads = 0;
  reg [2:0] state_prev = 3'd0;
  integer bin_address;
  integer bin_length;
  integer bin_limit;

  task automatic board_error(input string text);
    if (board_errors < 5) $display("%0d: bin %0d %s", tick, bin_address, text);
    board_errors++;
  endtask

  always @(posedge clk) begin
    bin_address = int'(dut.racq_ram_addr);
    bin_length  = int'(rdll_comp_len[7*(bin_address/64)+:7]);
    bin_limit   = (bin_length < 2) ? 0 : (WINDOW + bin_length - 1) / bin_length;
    if (rst_n) begin
      if (dut.racq_st_q == RBX_RACQ_ST_FOLD && state_prev != RBX_RACQ_ST_FOLD) begin
        for (int a = 0; a < BINS; a++) begin
          bin_written[a] = 1'b0;
          bin_writes[a]  = 0;
        end
      end
      if (dut.racq_ram_ce && dut.racq_ram_we && bin_address < BINS) begin
        if (bin_length < 2) board_error($sformatf("written at length %0d", bin_length));
        else if (!bin_written[bin_address] && dut.racq_ram_wdata != dut.racq_x_q)
          board_error($sformatf("first written in the window as %0d", $signed(dut.racq_ram_wdata)));
        bin_written[bin_address] = 1'b1;
        bin_writes[bin_address]++;
      end
      if (dut.racq_st_q == RBX_RACQ_ST_EVAL && dut.racq_ram_ce && !dut.racq_ram_we) begin
        board_reads++;
        if (!bin_written[bin_address] || bin_writes[bin_address] > bin_limit)
          board_error($sformatf(
                      "read after %0d writes at length %0d", bin_writes[bin_address], bin_length));
      end
    end
    state_prev <= dut.racq_st_q;
  end

  // Bins start at the limits, alternating in sign, so that one chip added to a stale bin of
  // either sign saturates it.
  task automatic preload_bins(input integer comp);
    for (int a = 0; a < 512; a++) begin
      if (comp < 0 || a / 64 == comp)
        dut.u_fold_ram.g_macro.g_tile[0].g_512x32.u_macro.u_model.sram_cells[a] =
            ((a / 64 + a) % 2 == 0) ? 32'h007f_ffff : 32'h0080_0000;
    end
  endtask

  // generator phases against the uplink, checked just after a chip end
  task automatic check_phases(input string label);
    longint delta;
    integer k;
    integer want;
    integer wrong;
    begin
      @(posedge clk);
      while (!rdll_chip_end) @(posedge clk);
      @(negedge clk);
      diff  = theta_at(tick - 1) - replica_at(rdll_chip_count, rdll_code_phase);
      delta = longint'($floor(diff + 0.5));
      wrong = 0;
      for (k = 0; k < 6; k = k + 1) begin
        if (sig_len[k] >= 2) begin
          want = sig_comp_phase(rdll_chip_count + delta, k);
          if (rdll_comp_phase[6*k+:6] != 6'(want)) begin
            $display("%s: component %0d (length %0d) at phase %0d, uplink at %0d", label, k,
                     sig_len[k], rdll_comp_phase[6*k+:6], want);
            wrong++;
          end
        end
      end
      $display("%s: component phases %s, chip offset %0d", label,
               (wrong == 0) ? "all right" : "WRONG", delta);
      failures += wrong;
    end
  endtask

  task automatic set_comp(input integer k, input integer length, input integer weight,
                          input [63:0] seq, input integer offset);
    sig_len[k] = length;
    sig_weight[k] = weight;
    sig_seq[k] = seq;
    sig_offset[k] = offset;
  endtask

  // the DLL's words, with component comp at length comp_len (comp -1 for none)
  function automatic [32*NCFG-1:0] dll_words(input integer comp, input integer comp_len);
    reg [32*NCFG-1:0] words;
    reg [39:0] freq;
    integer k;
    integer length;
    freq = 40'(longint'(RATE / SIG_CLOCK * 1099511627776.0));
    words = '0;
    words[32*RBX_RDLL_W_CTRL+:32] =
        32'd1 | (32'd1 << RBX_RDLL_CTRL_QUARTER) | (32'(sig_rclk) << RBX_RDLL_CTRL_RCLK_LSB) |
        (32'd3 << RBX_RDLL_CTRL_D_LSB) | (32'd8 << RBX_RDLL_CTRL_AMP_SHIFT_LSB) |
        (32'd50 << RBX_RDLL_CTRL_LOCK_CNT_LSB) | (32'd50 << RBX_RDLL_CTRL_LOSS_CNT_LSB);
    words[32*RBX_RDLL_W_FREQ_LO+:32] = freq[31:0];
    words[32*RBX_RDLL_W_FREQ_HI+:32] = {24'd0, freq[39:32]};
    words[32*RBX_RDLL_W_K1+:32] = {10'd0, 6'd0, 16'd1311};
    words[32*RBX_RDLL_W_K2+:32] = {10'd0, 6'd14, 16'd64389};
    words[32*RBX_RDLL_W_AMP_FLOOR+:32] = 32'd8000;
    words[32*RBX_RDLL_W_LOCK_THR+:32] = 32'd8000;
    for (k = 0; k < 6; k = k + 1) begin
      length = (k == comp) ? comp_len : sig_len[k];
      words[32*(RBX_RDLL_W_COMP0+k)+:32] = {16'd0, 8'(sig_weight[k]), 1'b0, 7'(length)};
      words[32*(RBX_RDLL_W_SEQ0+2*k)+:32] = sig_seq[k][31:0];
      words[32*(RBX_RDLL_W_SEQ0+2*k+1)+:32] = sig_seq[k][63:32];
    end
    dll_words = words;
  endfunction

  task automatic reload;
    @(posedge clk);
    rdll_reload <= 1'b1;
    racq_reload <= 1'b1;
    @(posedge clk);
    rdll_reload <= 1'b0;
    racq_reload <= 1'b0;
  endtask

  task automatic start(input real phase0, input integer comp, input integer comp_len);
    signal_on = 1'b0;
    cfg_committed = '0;
    racq_committed = '0;
    reload();
    repeat (20) @(posedge clk);
    theta0 = phase0;
    cfg_committed = dll_words(comp, comp_len);
    cfg_shadow = cfg_committed;
    racq_committed[32*RBX_RACQ_W_CTRL+:32] = 32'd1 | (32'(SHIFT) << RBX_RACQ_CTRL_SHIFT_LSB);
    racq_committed[32*RBX_RACQ_W_WINDOW+:32] = 32'(WINDOW);
    racq_committed[32*RBX_RACQ_W_RATIO+:32] = 32'd512;
    racq_committed[32*RBX_RACQ_W_CLK_THR+:32] = 32'd400000;
    @(posedge clk);
    start_tick = tick + 1;
    signal_on  = 1'b1;
    reload();
    clear_counts();
  endtask

  task automatic wait_lock(input string label);
    integer waited;
    waited = 0;
    while (!rdll_code_lock && waited < LOCK_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (!rdll_code_lock) begin
      $display("%s: no code lock after %0d clocks (dll state %0d, %0d failed windows)", label,
               waited, rdll_state, n_fail);
      failures++;
    end else begin
      $display("%s: code lock after %0d clocks, %0d failed windows", label, waited, n_fail);
    end
  endtask

  task automatic wait_track_windows(input integer count);
    integer waited;
    waited = 0;
    while (n_track_ok < count && waited < LOCK_LIMIT) begin
      @(posedge clk);
      waited++;
    end
  endtask

  task automatic check_quiet(input string label);
    bit sticky;
    sticky = racq_stat[32*RBX_RACQ_S_STATE+RBX_RACQ_STATE_SAT];
    $display("%s: %0d saturation events, sticky bit %0d, %0d scoreboard errors in %0d reads",
             label, n_sat, sticky, board_errors, board_reads);
    if (n_sat != 0 || sticky || board_errors != 0 || board_reads == 0) failures++;
    board_errors = 0;
    board_reads  = 0;
  endtask

  integer waited;
  integer pick;
  integer target;

  initial begin
    sig_init();
    for (int k = 0; k < 6; k++) set_comp(k, 0, 0, 64'd0, 0);
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);

    // lengths 2, 3 and 5, components 3 to 5 at length 0
    sig_rclk = 0;
    set_comp(0, 2, 1, 64'h1, 1);
    set_comp(1, 3, 1, 64'h3, 2);
    set_comp(2, 5, 1, 64'h13, 4);
    preload_bins(-1);
    start(0.21, -1, 0);
    wait_lock("unused components");
    check_phases("unused components");
    wait_track_windows(TRACK_WINDOWS);
    $display("unused components: %0d confirmed windows, %0d losses", n_track_ok, n_loss);
    if (n_track_ok < TRACK_WINDOWS || n_loss != 0 || n_load != 1) failures++;
    check_quiet("unused components");

    // The DLL starts without component 3 and takes its length in a commit while the first
    // window is folding, so the window must start again. Component 4 at length 1 is left out.
    set_comp(3, 7, 1, 64'h17, 3);
    set_comp(4, 1, 1, 64'h1, 0);
    preload_bins(-1);
    start(-0.4, 3, 0);
    waited = 0;
    while ((dut.racq_st_q != RBX_RACQ_ST_FOLD || racq_stat[32*RBX_RACQ_S_CHIPS+:24] < 24'd300) &&
           waited < LOCK_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    @(negedge clk);
    preload_bins(3);
    cfg_shadow  = dll_words(-1, 0);
    cfg_pending = 1'b1;
    $display("length commit: component 3 committed after %0d chips of the window",
             racq_stat[32*RBX_RACQ_S_CHIPS+:24]);
    wait_lock("length commit");
    check_phases("length commit");
    wait_track_windows(2);
    if (n_track_ok < 2 || n_loss != 0 || n_load != 1) begin
      $display("length commit: %0d confirmed windows, %0d losses, %0d loads", n_track_ok, n_loss,
               n_load);
      failures++;
    end
    check_quiet("length commit");

    // A length change lands between the load request and the chip end that takes it. The
    // component is shortened to its loaded phase, so the first loaded chip lies outside the new
    // length. The reload places the change exactly, where a commit waits for a dump.
    preload_bins(-1);
    start(0.33, -1, 0);
    waited = 0;
    while (!racq_load && waited < LOCK_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    @(negedge clk);
    pick   = -1;
    target = 0;
    for (int k = 1; k < 4; k++) begin
      if (int'(racq_phase[6*k+:6]) > target) begin
        pick   = k;
        target = int'(racq_phase[6*k+:6]);
      end
    end
    if (pick < 0 || target < 2) begin
      $display("load race: no loaded phase of 2 or more, phases %h", racq_phase);
      failures++;
    end else begin
      $display("load race: component %0d loaded at phase %0d, shortened to length %0d", pick,
               target, target);
      cfg_committed = dll_words(pick, target);
      cfg_shadow = cfg_committed;
      @(posedge clk);
      rdll_reload <= 1'b1;
      @(posedge clk);
      rdll_reload <= 1'b0;
      clear_counts();
      repeat (4 * WINDOW * 32) @(posedge clk);
      check_quiet("load race");
    end

    if (failures == 0) begin
      $display("TEST PASSED: racq_bins");
      $finish;
    end else begin
      $display("TEST FAILED: racq_bins: %0d checks failed", failures);
      $fatal(1, "racq_bins");
    end
  end

endmodule
