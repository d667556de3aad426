// rbx_rdll: clean band-limited code at several chip rates, spacings and arrival phases, tracking bias (3.7 M clocks)
module tb_rdll_track;

  // verilator lint_off UNUSEDPARAM
  `include "rbx_rdll_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer NCFG = RBX_RDLL_NCFG;
  localparam integer NSTAT = RBX_RDLL_NSTAT;
  localparam integer CASES = 9;
  localparam integer SETTLE = 90000;
  localparam integer MEASURE = 24000;
  localparam integer CASE_LIMIT = 400000;
  localparam integer WATCHDOG = 9000000;
  localparam real AMPLITUDE = 8000.0;
  localparam real BIAS_LIMIT_NS = 0.5;
  localparam real CODE_PERIOD = 154.0;
  localparam integer MIN_PERIODS = 12;
  localparam string TEST_NAME = "rdll_track";

  `include "rdll_signal.svh"

  `include "rdll_harness.svh"

  bit debug = 1'b0;
  integer only = -1;
  integer case_index = -1;
  integer failures = 0;

  // A coefficient commit while tracking lands on a dump and keeps lock. A commit that clears EN
  // lands on the next clock and quiets the unit.
  task automatic commit_checks;
    integer waited;
    cfg_shadow = cfg_committed;
    cfg_shadow[32*RBX_RDLL_W_K1+:16] = cfg_committed[32*RBX_RDLL_W_K1+:16] + 16'd100;
    @(posedge clk);
    cfg_pending <= 1'b1;
    waited = 0;
    @(posedge clk);
    while (cfg_pending && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    repeat (2000) @(posedge clk);
    if (ack_count != 1 || ack_at_dump != 1 || !rdll_code_lock ||
        cfg_committed[32*RBX_RDLL_W_K1+:16] != cfg_shadow[32*RBX_RDLL_W_K1+:16]) begin
      $display("commit in tracking: %0d acks, %0d on a dump, code lock %b", ack_count, ack_at_dump,
               rdll_code_lock);
      failures++;
    end
    cfg_shadow[32*RBX_RDLL_W_CTRL+RBX_RDLL_CTRL_EN] = 1'b0;
    @(posedge clk);
    cfg_pending <= 1'b1;
    @(negedge clk);
    if (!cfg_ack) begin
      $display("commit clearing EN not taken on the first clock");
      failures++;
    end
    repeat (3) @(posedge clk);
    if (rdll_code_lock || rdll_state != RBX_RDLL_ST_CLOCK || rdll_code_phase != 40'd0 || cfg_pending) begin
      $display("unit not quiet after EN was cleared");
      failures++;
    end
    $display("commits: coefficients taken on a dump in tracking, EN cleared on the next clock");
  endtask

  task automatic run_case(input string label, input real rate, input real omega, input integer d,
                          input real phase0, input bit quarter, input real doppler_word,
                          input bit aid, input [23:0] ratio);
    real bias_ns;
    real int_word;
    integer waited;
    integer periods;
    begin
      case_index++;
      if (only >= 0 && only != case_index) return;
      // quiet unit, then a fresh start with the signal at phase0 when the NCO starts
      signal_on = 1'b0;
      cfg_committed = '0;
      reload();
      repeat (20) @(posedge clk);
      cpll_freq = 40'(longint'(doppler_word));
      rc = rate;
      if (aid)
        rc = rate + doppler_word * $itor(
            $signed(ratio)
        ) / 4294967296.0 * SIG_CLOCK / 1099511627776.0;
      theta0 = phase0;
      composite = 1'b0;
      load_sent = 1'b0;
      configure(rate, omega, d, quarter, aid, ratio);
      @(posedge clk);
      start_tick = tick + 1;
      signal_on  = 1'b1;
      reload();

      // clock tracking, acquisition stand-in, code tracking
      waited = 0;
      while (rdll_state != RBX_RDLL_ST_ACQ && waited < CASE_LIMIT) begin
        @(posedge clk);
        waited++;
      end
      composite = 1'b1;
      while (!rdll_code_lock && waited < CASE_LIMIT) begin
        @(posedge clk);
        waited++;
      end
      if (!rdll_code_lock) begin
        $display("%s: no code lock after %0d clocks (state %0d)", label, waited, rdll_state);
        failures++;
      end else begin
        repeat ($rtoi(SETTLE * 6000.0 / omega)) @(posedge clk);
        err_sum   = 0.0;
        err_count = 0;
        measuring = 1'b1;
        // whole code periods, because the pattern of edges moves the loop with the code period
        periods   = $rtoi($ceil(MEASURE * rc / (CODE_PERIOD * SIG_CLOCK)));
        if (periods < MIN_PERIODS) periods = MIN_PERIODS;
        if (debug) begin
          for (int p = 0; p < 12; p++) begin
            err_sum   = 0.0;
            err_count = 0;
            repeat ($rtoi(CODE_PERIOD / rc * SIG_CLOCK)) @(posedge clk);
            $display("period %0d: mean %0.4f ns", p, err_sum / err_count / rc * 1.0e9);
          end
        end
        repeat ($rtoi(periods * CODE_PERIOD / rc * SIG_CLOCK)) @(posedge clk);
        measuring = 1'b0;
        bias_ns   = err_sum / err_count / rc * 1.0e9;
        int_word  = $itor($signed(stat_data[32*RBX_RDLL_S_INT_HI+:32])) * 256.0;
        $display(
            "%s: rate %0.1f chip/s spacing %s arrival %0.4f chip bias %0.4f ns over %0d samples, integrator %0.0f words",
            label, rc, quarter ? "1/4" : "1/2", phase0, bias_ns, err_count, int_word);
        if (bias_ns > BIAS_LIMIT_NS || bias_ns < -BIAS_LIMIT_NS) begin
          $display("%s: bias beyond %0.2f ns", label, BIAS_LIMIT_NS);
          failures++;
        end
        if (!rdll_code_lock) begin
          $display("%s: code lock lost during the measurement", label);
          failures++;
        end
        // aiding carries the Doppler, so the integrator stays near zero
        if (aid && (int_word > 0.02 * doppler_word * $itor(
                $signed(ratio)
            ) / 4294967296.0 || int_word < -0.02 * doppler_word * $itor(
                $signed(ratio)
            ) / 4294967296.0)) begin
          $display("%s: integrator %0.0f words took part of the aided Doppler of %0.0f words",
                   label, int_word, doppler_word * $itor($signed(ratio)) / 4294967296.0);
          failures++;
        end
      end
    end
  endtask

  // Clock tracking must hand over to code acquisition on exactly the LOCK_CNT-th update in a row
  // with a strong prompt, where abs(A) >> 8 reaches LOCK_THR.
  integer strong_run = 0;
  integer handovers = 0;
  reg [1:0] state_prev = RBX_RDLL_ST_CLOCK;
  wire [7:0] lock_cnt_set = cfg_committed[32*RBX_RDLL_W_CTRL+RBX_RDLL_CTRL_LOCK_CNT_LSB+:8];
  wire [19:0] lock_thr_set = cfg_committed[32*RBX_RDLL_W_LOCK_THR+:20];
  wire [19:0] amp_now = dut.rdll_amp;
  wire [19:0] amp_magnitude = amp_now[19] ? -amp_now : amp_now;
  always @(posedge clk) begin
    state_prev <= rdll_state;
    if (rdll_state == RBX_RDLL_ST_ACQ && state_prev == RBX_RDLL_ST_CLOCK) begin
      handovers++;
      if (strong_run != ((lock_cnt_set < 8'd2) ? 1 : lock_cnt_set)) begin
        $display("handover to code acquisition after %0d strong updates in a row, LOCK_CNT %0d",
                 strong_run, lock_cnt_set);
        failures++;
      end
    end
    if (rdll_state != RBX_RDLL_ST_CLOCK || !cfg_committed[32*RBX_RDLL_W_CTRL+RBX_RDLL_CTRL_EN]) strong_run = 0;
    else if (dut.rdll_update) strong_run = (amp_magnitude >= lock_thr_set) ? strong_run + 1 : 0;
  end

  always @(posedge clk) begin
    if (evt_sat && measuring) begin
      $display("saturation event while tracking a clean code");
      failures++;
    end
  end

  always @(posedge clk) begin
    if (debug && signal_on && dut.rdll_update && ((tick - start_tick) % 4096) < 64) begin
      diff = theta_at(tick) - replica_at(rdll_chip_count, rdll_code_phase);
      $display("%0d: state %0d amp %0d err %0d freq %0d E %0d P %0d L %0d diff %0.4f",
               tick - start_tick, rdll_state, $signed(dut.rdll_amp), $signed(dut.rdll_err),
               dut.rdll_freq, $signed(dut.rdll_early), $signed(dut.rdll_prompt),
               $signed(dut.rdll_late), diff);
    end
  end

  initial begin
    debug = $test$plusargs("debug");
    if (!$value$plusargs("only=%d", only)) only = -1;
    sig_init();
    setup_code();

    // a commit left pending in reset is never acknowledged, and the unit is quiet
    @(posedge clk);
    cfg_pending <= 1'b1;
    repeat (4) begin
      @(posedge clk);
      if (cfg_ack || rdll_fold_valid || rdll_chip_end || rdll_code_lock || evt_lock || evt_loss ||
          evt_sat || rdll_state != RBX_RDLL_ST_CLOCK) begin
        $display("unit not quiet in reset: cfg_ack %b", cfg_ack);
        failures++;
      end
    end
    cfg_pending = 1'b0;
    rst_n = 1'b1;
    repeat (5) @(posedge clk);

    run_case("q2m_a0", 2.0e6, 6000.0, 3, 0.03, 1'b1, 0.0, 1'b0, 24'd0);
    run_case("q2m_a1", 2.0e6, 6000.0, 3, 0.03 + 0.0625, 1'b1, 0.0, 1'b0, 24'd0);
    run_case("q2m_a2", 2.0e6, 6000.0, 3, 0.03 + 0.125, 1'b1, 0.0, 1'b0, 24'd0);
    run_case("q2m_a3", 2.0e6, 6000.0, 3, 0.03 + 0.1875, 1'b1, 0.0, 1'b0, 24'd0);
    run_case("h2m_a0", 2.0e6, 6000.0, 3, -0.2, 1'b0, 0.0, 1'b0, 24'd0);
    run_case("h2m_a2", 2.0e6, 6000.0, 3, -0.2 + 0.125, 1'b0, 0.0, 1'b0, 24'd0);
    run_case("q1m", 1.0e6, 6000.0, 3, 0.31, 1'b1, 0.0, 1'b0, 24'd0);
    run_case("h1m_aid", 1.2345e6, 6000.0, 3, 0.1, 1'b0, 3.4e9, 1'b1, 24'd2528000);
    run_case("h100k", 1.0e5, 500.0, 10, 0.27, 1'b0, 0.0, 1'b0, 24'd0);

    if (only < 0) commit_checks();
    if (handovers < CASES && only < 0) begin
      $display("%0d handovers to code acquisition seen in %0d cases", handovers, CASES);
      failures++;
    end

    if (failures == 0) begin
      $display("TEST PASSED: rdll_track");
      $finish;
    end else begin
      $display("TEST FAILED: rdll_track: %0d checks failed", failures);
      $fatal(1, "rdll_track");
    end
  end

endmodule
