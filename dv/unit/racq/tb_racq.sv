// rbx_racq with rbx_rdll: six-component acquisition, short disturbance, wrong phase, composite wrap, noise alone, core reset, saturated bins (1.8 M clocks)
module tb_racq;

  // verilator lint_off UNUSEDPARAM
  `include "rbx_rdll_regs.vh"
  `include "rbx_racq_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer NCFG = RBX_RDLL_NCFG;
  localparam integer NSTAT = RBX_RDLL_NSTAT;
  localparam integer RNCFG = RBX_RACQ_NCFG;
  localparam integer RNSTAT = RBX_RACQ_NSTAT;
  localparam integer LOCK_LIMIT = 900000;
  localparam integer NOISE_RUN = 500000;
  localparam integer WATCHDOG = 5000000;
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
      $display("TEST FAILED: racq: watchdog after %0d clocks", WATCHDOG);
      $fatal(1, "watchdog");
    end
  end

  // register file stand-ins
  reg [32*NCFG-1:0] cfg_committed = '0;
  reg [32*RNCFG-1:0] racq_committed = '0;
  reg [32*RNCFG-1:0] racq_shadow = '0;
  reg racq_pending = 1'b0;
  reg cfg_reload = 1'b0;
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
      .cfg_shadow(cfg_committed),
      .cfg_committed(cfg_committed),
      .cfg_reload(cfg_reload),
      .cfg_pending(1'b0),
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
      .cfg_shadow(racq_shadow),
      .cfg_committed(racq_committed),
      .cfg_reload(cfg_reload),
      .cfg_pending(racq_pending),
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
  bit noise_only = 1'b0;
  real noise_sigma = 8000.0;
  real sample_theta = 0.0;
  real sample_value;
  real diff;

  function automatic real theta_at(input longint t);
    theta_at = theta0 + rc * (t - start_tick) / SIG_CLOCK;
  endfunction

  function automatic real replica_at(input longint count, input reg [39:0] phase);
    replica_at = count + phase / 1099511627776.0;
  endfunction

  // sum of twelve uniforms, unit variance
  function automatic real gauss();
    real s;
    s = 0.0;
    for (int i = 0; i < 12; i++) s = s + $urandom_range(65535, 0) / 65536.0;
    gauss = s - 6.0;
  endfunction

  always @(posedge clk) begin
    if (signal_on && ((tick + 1 - start_tick) % 8 == 0)) begin
      wo_valid <= 1'b1;
      sample_theta = theta_at(tick + 1);
      if (noise_only) sample_value = noise_sigma * gauss();
      else sample_value = AMPLITUDE * sig_value(sample_theta, rc, 1'b1);
      if (sample_value > 32767.0) sample_value = 32767.0;
      if (sample_value < -32768.0) sample_value = -32768.0;
      wo_q <= 16'($rtoi($floor(sample_value + 0.5)));
    end else begin
      wo_valid <= 1'b0;
    end
  end

  // commit handshake as the register file does it
  integer racq_acks = 0;
  integer racq_acks_on_done = 0;
  always @(posedge clk) begin
    if (racq_cfg_ack) begin
      racq_committed <= racq_shadow;
      racq_pending <= 1'b0;
      racq_acks <= racq_acks + 1;
      if (racq_done) racq_acks_on_done <= racq_acks_on_done + 1;
    end
  end

  // event counts
  integer n_done = 0;
  integer n_fail = 0;
  integer n_load = 0;
  integer n_lock = 0;
  integer n_loss = 0;
  integer n_track_ok = 0;
  integer failures = 0;
  bit saw_track = 1'b0;
  bit sat_allowed = 1'b0;
  integer n_sat = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      // the units are still in reset
    end else begin
      if (evt_done) n_done++;
      if (evt_fail) n_fail++;
      if (racq_load) n_load++;
      if (evt_lock) n_lock++;
      if (evt_loss) n_loss++;
      if (racq_done && racq_ok && rdll_state == RBX_RDLL_ST_TRACK) n_track_ok++;
      if (rdll_state == RBX_RDLL_ST_TRACK) saw_track = 1'b1;
      if (racq_evt_sat && sat_allowed) begin
        n_sat++;
      end else if (racq_evt_sat) begin
        $display("%0d: fold bin saturated", tick);
        failures++;
      end
    end
  end

  task automatic clear_counts;
    n_done = 0;
    n_fail = 0;
    n_load = 0;
    n_lock = 0;
    n_loss = 0;
    n_track_ok = 0;
    saw_track = 1'b0;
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
      $display("%s: component phases %s, chip offset %0d, residual %0.4f chip", label,
               (wrong == 0) ? "all right" : "WRONG", delta, diff - delta);
      failures += wrong;
    end
  endtask

  task automatic set_word(input integer index, input [31:0] value);
    cfg_committed[32*index+:32] = value;
  endtask

  task automatic reload;
    @(posedge clk);
    cfg_reload <= 1'b1;
    @(posedge clk);
    cfg_reload <= 1'b0;
  endtask

  task automatic set_comp(input integer k, input integer length, input integer weight,
                          input [63:0] seq, input integer offset);
    sig_len[k] = length;
    sig_weight[k] = weight;
    sig_seq[k] = seq;
    sig_offset[k] = offset;
  endtask

  task automatic configure(input bit any_prompt, input integer window, input integer shift);
    reg [39:0] word;
    integer k;
    word = 40'(longint'(RATE / SIG_CLOCK * 1099511627776.0));
    cfg_committed = '0;
    set_word(RBX_RDLL_W_CTRL,
             32'd1 | (32'd1 << RBX_RDLL_CTRL_QUARTER) | (32'(sig_rclk) << RBX_RDLL_CTRL_RCLK_LSB) |
             (32'd3 << RBX_RDLL_CTRL_D_LSB) | (32'd8 << RBX_RDLL_CTRL_AMP_SHIFT_LSB) |
             (32'd50 << RBX_RDLL_CTRL_LOCK_CNT_LSB) | (32'd50 << RBX_RDLL_CTRL_LOSS_CNT_LSB));
    set_word(RBX_RDLL_W_FREQ_LO, word[31:0]);
    set_word(RBX_RDLL_W_FREQ_HI, {24'd0, word[39:32]});
    // natural frequency 6000 rad/s, damping 1, as in the tracking test
    set_word(RBX_RDLL_W_K1, {10'd0, 6'd0, 16'd1311});
    set_word(RBX_RDLL_W_K2, {10'd0, 6'd14, 16'd64389});
    set_word(RBX_RDLL_W_AMP_FLOOR, 32'd8000);
    set_word(RBX_RDLL_W_LOCK_THR, any_prompt ? 32'd0 : 32'd8000);
    for (k = 0; k < 6; k = k + 1) begin
      set_word(RBX_RDLL_W_COMP0 + k, {16'd0, 8'(sig_weight[k]), 1'b0, 7'(sig_len[k])});
      set_word(RBX_RDLL_W_SEQ0 + 2 * k, sig_seq[k][31:0]);
      set_word(RBX_RDLL_W_SEQ0 + 2 * k + 1, sig_seq[k][63:32]);
    end
    racq_committed = '0;
    racq_committed[32*RBX_RACQ_W_CTRL+:32] = 32'd1 | (32'(shift) << RBX_RACQ_CTRL_SHIFT_LSB);
    racq_committed[32*RBX_RACQ_W_WINDOW+:32] = 32'(window);
    racq_committed[32*RBX_RACQ_W_RATIO+:32] = 32'd512;
    racq_committed[32*RBX_RACQ_W_CLK_THR+:32] = 32'd400000;
  endtask

  task automatic start(input real phase0, input bit noise, input bit any_prompt,
                       input integer window, input integer shift);
    signal_on = 1'b0;
    cfg_committed = '0;
    racq_committed = '0;
    reload();
    repeat (20) @(posedge clk);
    theta0 = phase0;
    noise_only = noise;
    configure(any_prompt, window, shift);
    racq_shadow = racq_committed;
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

  integer loss_start;
  integer window_start;

  initial begin
    sig_init();
    for (int k = 0; k < 6; k++) set_comp(k, 0, 0, 64'd0, 0);

    // in reset every status word reads 0 and no strobe is raised
    repeat (2) @(posedge clk);
    repeat (3) begin
      @(posedge clk);
      if (racq_stat != '0 || racq_load || racq_done || evt_done || evt_fail || racq_evt_sat ||
          racq_cfg_ack) begin
        $display("core reset: racq status %h or strobes not at reset values", racq_stat);
        failures++;
      end
    end
    rst_n = 1'b1;
    repeat (5) @(posedge clk);

    // six components, range clock weight 2, the others 1 each
    sig_rclk = 0;
    set_comp(0, 2, 2, 64'h1, 1);
    set_comp(1, 7, 1, 64'h17, 5);
    set_comp(2, 11, 1, 64'h23b, 9);
    set_comp(3, 15, 1, 64'h9af, 3);
    set_comp(4, 19, 1, 64'h30af3, 17);
    set_comp(5, 23, 1, 64'h5335f, 12);
    start(0.17, 1'b0, 1'b0, 2048, 4);
    wait_lock("six components");
    check_phases("six components");
    wait_track_windows(2);
    if (n_track_ok < 2 || n_loss != 0 || n_load != 1) begin
      $display("six components: %0d confirmed windows, %0d losses, %0d loads", n_track_ok, n_loss,
               n_load);
      failures++;
    end

    // a commit in tracking waits for the end of a window
    racq_shadow[32*RBX_RACQ_W_WINDOW+:32] = 32'd1536;
    @(posedge clk);
    racq_pending <= 1'b1;
    loss_start = tick;
    @(posedge clk);
    while (racq_pending && tick - loss_start < LOCK_LIMIT) @(posedge clk);
    if (racq_acks != 1 || racq_acks_on_done != 1 || racq_committed[32*RBX_RACQ_W_WINDOW+:24] != 24'd1536) begin
      $display("commit in tracking: %0d acks, %0d at the end of a window", racq_acks,
               racq_acks_on_done);
      failures++;
    end else begin
      $display("commit in tracking: taken at the end of a window");
    end

    // A component moved for one window length fails at most two windows in a row, which the
    // default of three failed windows before loss rides through.
    clear_counts();
    sig_offset[3] = sig_offset[3] + 4;
    repeat (1536 * 32) @(posedge clk);
    sig_offset[3] = sig_offset[3] - 4;
    repeat (3 * 1536 * 32) @(posedge clk);
    if (n_fail == 0 || n_loss != 0 || !rdll_code_lock) begin
      $display("short disturbance: %0d failed windows, %0d losses, lock %0d", n_fail, n_loss,
               rdll_code_lock);
      failures++;
    end else begin
      $display("short disturbance: %0d failed windows, code lock kept", n_fail);
    end

    // the uplink moves one component by four chips: the tracking check must drop code lock
    clear_counts();
    sig_offset[3] = sig_offset[3] + 4;
    loss_start = tick;
    while (n_loss == 0 && tick - loss_start < LOCK_LIMIT) @(posedge clk);
    if (n_loss == 0 || rdll_code_lock) begin
      $display("wrong phase: code lock kept");
      failures++;
    end else begin
      $display("wrong phase: code lock dropped after %0d clocks", tick - loss_start);
    end
    wait_lock("reacquisition");
    check_phases("reacquisition");

    // range clock weight 4: the others correlate at 1/16 only, so the window is longer
    sig_weight[0] = 4;
    start(0.05, 1'b0, 1'b0, 16384, 6);
    wait_lock("clock weight 4");
    check_phases("clock weight 4");

    // short composite (period 210 chips) that wraps several times in the window
    for (int k = 0; k < 6; k++) set_comp(k, 0, 0, 64'd0, 0);
    sig_rclk = 0;
    set_comp(0, 2, 2, 64'h1, 0);
    set_comp(1, 3, 1, 64'h3, 2);
    set_comp(2, 5, 1, 64'h17, 3);
    set_comp(3, 7, 1, 64'h17, 6);
    start(-0.3, 1'b0, 1'b0, 1000, 4);
    wait_lock("wrapping composite");
    check_phases("wrapping composite");

    // core reset in the middle of tracking: everything quiet at once, then a reload and a new lock
    @(negedge clk);
    rst_n = 1'b0;
    #1;
    if (rdll_code_lock || rdll_state != RBX_RDLL_ST_CLOCK || racq_load || racq_done || cfg_ack ||
        racq_cfg_ack || rdll_code_phase != 40'd0) begin
      $display("core reset: outputs not quiet");
      failures++;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    reload();
    clear_counts();
    wait_lock("after core reset");
    check_phases("after core reset");

    // noise alone: the DLL is forced through to acquisition, and every window must fail
    for (int k = 0; k < 6; k++) set_comp(k, 0, 0, 64'd0, 0);
    sig_rclk = 0;
    set_comp(0, 2, 2, 64'h1, 1);
    set_comp(1, 7, 1, 64'h17, 5);
    set_comp(2, 11, 1, 64'h23b, 9);
    set_comp(3, 15, 1, 64'h9af, 3);
    set_comp(4, 19, 1, 64'h30af3, 17);
    set_comp(5, 23, 1, 64'h5335f, 12);
    start(0.0, 1'b1, 1'b1, 2048, 4);
    repeat (NOISE_RUN) @(posedge clk);
    $display("noise alone: %0d failed windows, %0d successes, %0d loads, tracking %0s", n_fail,
             n_done, n_load, saw_track ? "reached" : "never reached");
    if (n_fail < 3 || n_done != 0 || n_load != 0 || saw_track) failures++;

    // range clock alone at SHIFT 0: from about 350 chips on, both clock bins sit at their limits,
    // +(2^23 - 1) and -2^23, so the best clock correlation is exactly 2^24 - 1
    for (int k = 0; k < 6; k++) set_comp(k, 0, 0, 64'd0, 0);
    sig_rclk = 0;
    set_comp(0, 2, 1, 64'h1, 1);
    sat_allowed = 1'b1;
    start(0.1, 1'b0, 1'b0, 2048, 0);
    window_start = tick;
    while (!racq_done && tick - window_start < LOCK_LIMIT) @(posedge clk);
    @(posedge clk);
    $display("saturated bins: %0d saturation events, clock correlation %0d, status %h", n_sat,
             $signed(racq_stat[32*RBX_RACQ_S_CLOCK_CORR+:32]), racq_stat[32*RBX_RACQ_S_STATE+:32]);
    if (n_sat == 0 || !racq_stat[32*RBX_RACQ_S_STATE+RBX_RACQ_STATE_SAT] ||
        racq_stat[32*RBX_RACQ_S_CLOCK_CORR+:32] != 32'd16777215) begin
      $display("saturated bins: wrong clock correlation or no saturation flag");
      failures++;
    end

    if (failures == 0) begin
      $display("TEST PASSED: racq");
      $finish;
    end else begin
      $display("TEST FAILED: racq: %0d checks failed", failures);
      $fatal(1, "racq");
    end
  end

endmodule
