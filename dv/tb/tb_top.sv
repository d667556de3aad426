// Top-level testbench of rbx_top
`timescale 1ns / 100fs

module tb_top;

`ifdef RBX_BUILD
  localparam int BUILD = `RBX_BUILD;
`else
  localparam int BUILD = 0;
`endif

  `include "rbx_defs.vh"
  `include "rbx_regmap.vh"
  `include "rbx_ddc_regs.vh"
  `include "rbx_agc_regs.vh"
  `include "rbx_cpll_regs.vh"
  `include "rbx_xnco_regs.vh"
  `include "rbx_dlmod_regs.vh"

  localparam real CLK_PERIOD_NS = 15.625;
  localparam real FS_HZ = 64.0e6;
  localparam real PI = 3.141592653589793;
  localparam real TWO_PI = 2.0 * PI;

  // clock and resets
  logic clk = 1'b0;
  logic rst_n;
  logic presetn;
  longint unsigned cycle = 0;

  always #(CLK_PERIOD_NS / 2.0) clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // design ports
  logic signed [RBX_ADC_W-1:0] adc_data;
  logic signed [RBX_DAC_W-1:0] dac_data;
  logic [RBX_GAIN_W-1:0] agc_gain;
  logic [RBX_APB_AW-1:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [RBX_APB_DW-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [RBX_APB_DW-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  logic [RBX_TC_TDATA_W-1:0] tc_tdata;
  logic tc_tvalid;
  logic tc_tready;
  logic tc_bit;
  logic tc_clk;
  logic tc_lock;
  logic tm_data;
  logic tm_clk;
  logic pps;

  real if_sample;
  real bb_i;
  real bb_q;
  real carrier_phase;
  real code_phase;

  rbx_top #(
      .BUILD(BUILD)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .presetn  (presetn),
      .adc_data (adc_data),
      .dac_data (dac_data),
      .agc_gain (agc_gain),
      .paddr    (paddr),
      .psel     (psel),
      .penable  (penable),
      .pwrite   (pwrite),
      .pwdata   (pwdata),
      .pstrb    (pstrb),
      .pprot    (pprot),
      .prdata   (prdata),
      .pready   (pready),
      .pslverr  (pslverr),
      .irq      (irq),
      .tc_tdata (tc_tdata),
      .tc_tvalid(tc_tvalid),
      .tc_tready(tc_tready),
      .tc_bit   (tc_bit),
      .tc_clk   (tc_clk),
      .tc_lock  (tc_lock),
      .tm_data  (tm_data),
      .tm_clk   (tm_clk),
      .pps      (pps)
  );

  rbx_uplink_gen #(
      .SEED(1)
  ) u_gen (
      .clk          (clk),
      .if_sample    (if_sample),
      .bb_i         (bb_i),
      .bb_q         (bb_q),
      .carrier_phase(carrier_phase),
      .code_phase   (code_phase)
  );

  rbx_adc_model #(
      .ADC_W (RBX_ADC_W),
      .GAIN_W(RBX_GAIN_W)
  ) u_adc (
      .clk      (clk),
      .if_sample(if_sample),
      .agc_gain (agc_gain),
      .adc_data (adc_data)
  );

  rbx_apb_bfm #(
      .ADDR_W(RBX_APB_AW),
      .DATA_W(RBX_APB_DW)
  ) u_apb (
      .clk    (clk),
      .paddr  (paddr),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  rbx_dac_monitor #(
      .DAC_W(RBX_DAC_W)
  ) u_dac (
      .clk     (clk),
      .dac_data(dac_data)
  );

  rbx_tm_source u_tm (
      .clk    (clk),
      .tm_clk (tm_clk),
      .tm_data(tm_data)
  );

  rbx_tc_sink u_tc (
      .clk      (clk),
      .rst_n    (rst_n),
      .tc_tdata (tc_tdata),
      .tc_tvalid(tc_tvalid),
      .tc_tready(tc_tready),
      .tc_bit   (tc_bit),
      .tc_clk   (tc_clk),
      .tc_lock  (tc_lock)
  );

  rbx_pps_model u_pps (.pps(pps));

  rbx_ref_model #(
      .BUILD(BUILD)
  ) u_ref (
      .clk    (clk),
      .paddr  (paddr),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .pwdata (pwdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  // ---------------------------------------------------------------------
  // verdict and watchdog

  string test_name = "regs_top";
  longint unsigned watchdog_cycles = 2_000_000;
  int unsigned soft_errors = 0;
  bit verbose = 1'b0;

  task automatic fail(input string reason);
    $display("TEST FAILED: %s: %s", test_name, reason);
    $fatal(1);
  endtask

  // a failed check that lets the test finish its measurement
  task automatic check(input bit ok, input string what);
    if (!ok) begin
      soft_errors++;
      $display("check failed at cycle %0d: %s", cycle, what);
    end else if (verbose) begin
      $display("check passed at cycle %0d: %s", cycle, what);
    end
  endtask

  task automatic finish_test();
    int unsigned checker_errors;
    checker_errors = u_dut.u_turnaround_chk.fail_count + u_dut.u_sat_chk.fail_count +
        u_apb.protocol_errors + u_tc.protocol_errors;
    if (checker_errors != 0) fail($sformatf("%0d checker or protocol errors", checker_errors));
    if (soft_errors != 0) fail($sformatf("%0d checks failed", soft_errors));
    $display("%0d clocks, %0d turnaround checks", cycle, u_dut.u_turnaround_chk.check_count);
    $display("TEST PASSED: %s", test_name);
    $finish;
  endtask

  always @(posedge clk) begin
    if (cycle == watchdog_cycles) fail($sformatf("watchdog after %0d clocks", watchdog_cycles));
  end

  task automatic set_watchdog(input longint unsigned clocks);
    watchdog_cycles = cycle + clocks;
  endtask

  task automatic wait_clocks(input longint unsigned clocks);
    for (longint unsigned k = 0; k < clocks; k++) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------
  // resets

  // both pins together, asynchronous assertion
  task automatic reset_all(input int clocks);
    rst_n   = 1'b0;
    presetn = 1'b0;
    u_ref.reset_registers();
    repeat (clocks) @(posedge clk);
    #(CLK_PERIOD_NS / 4.0);
    rst_n   = 1'b1;
    presetn = 1'b1;
  endtask

  task automatic pulse_rst_n(input int clocks);
    @(posedge clk);
    #(CLK_PERIOD_NS / 4.0);
    rst_n = 1'b0;
    u_ref.reset_core();
    repeat (clocks) @(posedge clk);
    #(CLK_PERIOD_NS / 4.0);
    rst_n = 1'b1;
  endtask

  task automatic pulse_presetn(input int clocks);
    @(posedge clk);
    #(CLK_PERIOD_NS / 4.0);
    presetn = 1'b0;
    u_ref.reset_registers();
    repeat (clocks) @(posedge clk);
    #(CLK_PERIOD_NS / 4.0);
    presetn = 1'b1;
  endtask

  // ---------------------------------------------------------------------
  // register access

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data);
    bit err;
    u_apb.write(addr, data, err);
    if (err) fail($sformatf("PSLVERR on write of 0x%08h to 0x%03h", data, addr));
  endtask

  task automatic reg_write_expect(input logic [11:0] addr, input logic [31:0] data,
                                  input bit expect_err, input string what);
    bit err;
    u_apb.write(addr, data, err);
    check(err == expect_err, $sformatf(
          "%s: write 0x%03h PSLVERR %0d, expected %0d", what, addr, err, expect_err));
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
    bit err;
    u_apb.read(addr, data, err);
    if (err) fail($sformatf("PSLVERR on read of 0x%03h", addr));
  endtask

  task automatic cfg_write(input logic [3:0] block, input int word, input logic [31:0] data);
    reg_write(u_ref.cfg_addr(block, word), data);
  endtask

  task automatic stat_read(input logic [3:0] block, input int word, output logic [31:0] data);
    reg_read(u_ref.stat_addr(block, word), data);
  endtask

  // Commit groups and wait until the pending bits clear.
  task automatic commit(input logic [RBX_GRP_N-1:0] groups, input longint unsigned max_clocks);
    logic [31:0] pending;
    longint unsigned start;
    reg_write(RBX_SYS_COMMIT, 32'(groups));
    start = cycle;
    forever begin
      reg_read(RBX_SYS_COMMIT, pending);
      if ((pending[RBX_GRP_N-1:0] & groups) == '0) break;
      if (cycle - start > max_clocks)
        fail($sformatf("commit 0x%03h still pending after %0d clocks", groups, max_clocks));
    end
    u_ref.commits_taken(groups);
  endtask

  task automatic read_flags(output logic [31:0] flags);
    reg_read(RBX_SYS_FLAGS, flags);
  endtask

  task automatic clear_flags();
    reg_write(RBX_SYS_FLAGS, '1);
  endtask

  // ---------------------------------------------------------------------
  // unit settings

  // carrier loop gain words from a noise bandwidth and a dump exponent
  function automatic logic [31:0] cpll_gain_word(input real gain);
    real k;
    int  shift;
    int  mant;
    k = gain / 65536.0;
    shift = $rtoi($floor($ln(65535.0 / k) / $ln(2.0)));
    if (shift < 0) shift = 0;
    if (shift > 63) shift = 63;
    mant = $rtoi($floor(k * (2.0 ** shift) + 0.5));
    if (mant > 65535) mant = 65535;
    return (32'(shift) << RBX_CPLL_K_SHIFT_LSB) | 32'(mant);
  endfunction

  task automatic cpll_gains(input real bl_hz, input int d, output logic [31:0] k1,
                            output logic [31:0] k2, output logic [31:0] k3);
    real w0;
    real t;
    real kn;
    w0 = bl_hz / 0.7845;
    t  = (2.0 ** d) * 125.0e-9;
    kn = TWO_PI * FS_HZ / (2.0 ** RBX_NCO_W);
    k1 = cpll_gain_word(2.4 * w0 / kn);
    k2 = cpll_gain_word(1.1 * w0 * w0 * t / kn);
    k3 = cpll_gain_word(w0 * w0 * w0 * t * t / kn);
  endtask

  typedef struct {
    real wide_bl_hz;
    int  wide_d;
    real track_bl_hz;
    int  track_d;
    real preset_hz;
    int  amp_shift;
    int  amp_floor;
    int  lock_win;
    real lock_frac;
    int  lock_count;
    int  loss_count;
    int  timeout;
  } cpll_setup_t;

  // The DDC turns an ADC tone of amplitude A into a complex tone of about
  // 2A, and the disabled AGC passes it. The floor is a quarter of the
  // carrier amplitude in dump units (wipe-off LSB times 256).
  function automatic int amp_floor_for(input real carrier_amp_fs);
    return $rtoi(carrier_amp_fs * 8191.0 * 2.0 * 256.0 / 4.0);
  endfunction

  function automatic cpll_setup_t cpll_default(input real preset_hz);
    cpll_setup_t s;
    s.wide_bl_hz = 1000.0;
    s.wide_d = 3;
    s.track_bl_hz = 300.0;
    s.track_d = 6;
    s.preset_hz = preset_hz;
    s.amp_shift = 4;
    s.amp_floor = amp_floor_for(0.5);
    s.lock_win = 14;
    s.lock_frac = 0.5;
    s.lock_count = 2;
    s.loss_count = 4;
    s.timeout = 0;
    void'($value$plusargs("WIDE_D=%d", s.wide_d));
    void'($value$plusargs("TRACK_D=%d", s.track_d));
    void'($value$plusargs("WIDE_BL=%f", s.wide_bl_hz));
    void'($value$plusargs("TRACK_BL=%f", s.track_bl_hz));
    return s;
  endfunction

  // writes the shadow copy of the carrier loop, enabled, preset search
  task automatic cpll_write(input cpll_setup_t s);
    logic [31:0] k1, k2, k3;
    longint preset;
    preset = u_ref.hz_to_fcw(s.preset_hz);
    cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_PRESET_LO, preset[31:0]);
    cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_PRESET_HI, 32'(preset[39:32]));
    cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_LOOP,
              (32'(s.wide_d) << RBX_CPLL_LOOP_WIDE_D_LSB) |
              (32'(s.track_d) << RBX_CPLL_LOOP_TRACK_D_LSB) |
              (32'(s.amp_shift) << RBX_CPLL_LOOP_AMP_SHIFT_LSB));
    cpll_gains(s.wide_bl_hz, s.wide_d, k1, k2, k3);
    cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_WIDE_K1, k1);
    cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_WIDE_K2, k2);
    cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_WIDE_K3, k3);
    cpll_gains(s.track_bl_hz, s.track_d, k1, k2, k3);
    cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_TRACK_K1, k1);
    cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_TRACK_K2, k2);
    cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_TRACK_K3, k3);
    cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_AMP_FLOOR, 32'(s.amp_floor));
    cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_LOCK,
              (32'(s.lock_win) << RBX_CPLL_LOCK_WIN_LSB) | (32'($rtoi(s.lock_frac * 65536.0
              )) << RBX_CPLL_LOCK_FRAC_LSB));
    cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_LOCK_COUNT,
              (32'(s.lock_count) << RBX_CPLL_LOCK_CNT_LSB) |
              (32'(s.loss_count) << RBX_CPLL_LOSS_CNT_LSB));
    cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_TIMEOUT, 32'(s.timeout));
    cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_CTRL,
              (32'd1 << RBX_CPLL_CTRL_EN) | (32'd1 << RBX_CPLL_CTRL_PRESET_EN));
  endtask

  task automatic ddc_enable();
    cfg_write(RBX_BLK_DDC, RBX_DDC_W_CTRL, 32'd1 << RBX_DDC_CTRL_EN);
  endtask

  task automatic xnco_write(input bit enable, input bit coherent, input int m, input int n,
                            input real noncoherent_hz);
    longint fcw;
    fcw = u_ref.hz_to_fcw(noncoherent_hz);
    cfg_write(RBX_BLK_XNCO, RBX_XNCO_W_M, 32'(m));
    cfg_write(RBX_BLK_XNCO, RBX_XNCO_W_N, 32'(n));
    cfg_write(RBX_BLK_XNCO, RBX_XNCO_W_FREQ_LO, fcw[31:0]);
    cfg_write(RBX_BLK_XNCO, RBX_XNCO_W_FREQ_HI, 32'(fcw[39:32]));
    cfg_write(RBX_BLK_XNCO, RBX_XNCO_W_CTRL,
              (32'(enable) << RBX_XNCO_CTRL_EN) | (32'(coherent) << RBX_XNCO_CTRL_COHERENT));
  endtask

  `include "rbx_tb_units.svh"

  // ---------------------------------------------------------------------
  // carrier observation

  function automatic bit carrier_locked();
    return u_dut.cpll_lock === 1'b1;
  endfunction


  function automatic real cpll_phase_cycles();
    return $itor(u_dut.cpll_phase) / (2.0 ** RBX_NCO_W);
  endfunction

  // Carrier phase error: uplink NCO against the generator's true phase,
  // both unwrapped here, with a delay line that aligns the generator to the
  // NCO's view of it.
  localparam int TRUE_DELAY_MAX = 1024;
  real true_phase_hist[TRUE_DELAY_MAX];
  int true_phase_wr = 0;
  int true_phase_delay = 0;
  real nco_unwrapped = 0.0;
  real nco_last = 0.0;
  real phase_error_cycles = 0.0;

  always @(negedge clk) begin
    real now;
    real step;
    true_phase_hist[true_phase_wr] = carrier_phase;
    true_phase_wr = (true_phase_wr + 1) % TRUE_DELAY_MAX;
    now = $isunknown(u_dut.cpll_phase) ? 0.0 : cpll_phase_cycles();
    step = now - nco_last;
    step = step - $floor(step + 0.5);
    nco_unwrapped = nco_unwrapped + step;
    nco_last = now;
    phase_error_cycles = true_phase_hist[(true_phase_wr - 1 - true_phase_delay +
                                          2 * TRUE_DELAY_MAX) % TRUE_DELAY_MAX] - nco_unwrapped;
  end

  task automatic wait_lock(input longint unsigned max_clocks, output longint unsigned clocks);
    longint unsigned start;
    start = cycle;
    while (!carrier_locked()) begin
      @(posedge clk);
      if (verbose && (cycle - start) % 65536 == 0) begin
        logic [31:0] state;
        logic [31:0] amplitude;
        logic [31:0] lock_iq;
        logic [31:0] lock_run;
        stat_read(RBX_BLK_CPLL, RBX_CPLL_S_STATE, state);
        stat_read(RBX_BLK_CPLL, RBX_CPLL_S_AMPLITUDE, amplitude);
        stat_read(RBX_BLK_CPLL, RBX_CPLL_S_LOCK_IQ, lock_iq);
        stat_read(RBX_BLK_CPLL, RBX_CPLL_S_LOCK_RUN, lock_run);
        $display("  %0d: STATE 0x%08h AMPLITUDE %0d LOCK_IQ %0d/%0d LOCK_RUN 0x%04h error %.3f",
                 cycle, state, $signed(amplitude[23:0]), $signed(lock_iq[15:0]),
                 $signed(lock_iq[31:16]), lock_run[15:0], phase_error_cycles);
      end
      if (cycle - start > max_clocks)
        fail($sformatf("no carrier lock within %0d clocks", max_clocks));
    end
    clocks = cycle - start;
  endtask

  // running statistics of a residual sampled every clock
  typedef struct {
    longint n;
    real sum;
    real sum_sq;
    real low;
    real high;
  } stats_t;

  function automatic stats_t stats_empty();
    stats_t s;
    s.n = 0;
    s.sum = 0.0;
    s.sum_sq = 0.0;
    s.low = 1.0e300;
    s.high = -1.0e300;
    return s;
  endfunction

  function automatic stats_t stats_add(input stats_t s, input real x);
    stats_t r;
    r = s;
    r.n = r.n + 1;
    r.sum = r.sum + x;
    r.sum_sq = r.sum_sq + x * x;
    if (x < r.low) r.low = x;
    if (x > r.high) r.high = x;
    return r;
  endfunction

  function automatic real stats_mean(input stats_t s);
    return (s.n > 0) ? s.sum / s.n : 0.0;
  endfunction

  function automatic real stats_rms_about_mean(input stats_t s);
    real m;
    if (s.n < 2) return 0.0;
    m = s.sum / s.n;
    return $sqrt((s.sum_sq / s.n - m * m) > 0.0 ? (s.sum_sq / s.n - m * m) : 0.0);
  endfunction

  // Downlink against M/N times the true uplink phase, on every clock.
  bit coherence_on = 1'b0;
  real coherence_ratio = 1.0;
  stats_t coherence;

  always @(negedge clk) begin
    if (coherence_on)
      coherence = stats_add(coherence, u_dac.phase_cycles - coherence_ratio * carrier_phase);
  end

  task automatic coherence_start(input int m, input int n);
    coherence_ratio = $itor(m) / $itor(n);
    coherence = stats_empty();
    coherence_on = 1'b1;
  endtask

  task automatic coherence_stop();
    coherence_on = 1'b0;
  endtask

  // ---------------------------------------------------------------------
  // common scenario pieces

  // Uplink at amp (ADC full-scale units) with a Doppler offset and rate.
  task automatic uplink_carrier(input real amp, input real offset_hz, input real rate_hz_s,
                                input real cn0_dbhz);
    u_gen.set_carrier(amp, offset_hz, rate_hz_s);
    u_gen.set_cn0(cn0_dbhz);
    u_gen.set_tc(0.0, 0.0, 0.0, 0);
    u_gen.set_ranging(0.0, 0.0, 1);
    u_gen.set_phase_noise(0.0, 0.0);
    u_gen.set_enable(1'b1);
  endtask

  // Carrier amplitude that puts the IF noise at noise_rms (ADC full-scale
  // units) for a given C/N0, so the ADC does not clip on noise. The
  // generator's IF noise variance is amp^2 fs / (4 C/N0).
  function automatic real uplink_amp_for_cn0(input real cn0_dbhz, input real noise_rms);
    return noise_rms * $sqrt(4.0 * (10.0 ** (cn0_dbhz / 10.0)) / FS_HZ);
  endfunction

  task automatic start_up();
    int start_clocks;
    start_clocks = 4 + $urandom_range(0, 5);
    u_adc.set_vga(0.25, 8, 1.0, 0.0);
    reset_all(start_clocks);
    repeat (4) @(posedge clk);
  endtask

  `include "lock_track.svh"
  `include "lock_mod.svh"
  `include "bw_commit_ramp.svh"
  `include "reset_tests.svh"
  `include "coh_switch.svh"
  `include "agc_step.svh"
  `include "sfdr.svh"
  `include "regs_top.svh"
  `include "phase_err_short.svh"
  `include "acq_common.svh"
  `include "acq_lock.svh"
  `include "acq_noise.svh"
  `include "review_narrow_reacq.svh"
  `include "review_false_lock_idle.svh"
  `include "review_commit_disable.svh"
  `include "review_reset_assert.svh"
`ifdef RBX_RNG_TESTS
  // The ranging tests are built apart, because Verilator cannot build them with the rest in the test time.
  `include "rng_common.svh"
  `include "rng_delay.svh"
  `include "rng_acq.svh"
  `include "rng_loss.svh"
  `include "rng_coh_switch.svh"
`endif

  // ---------------------------------------------------------------------
  // test selection

  initial begin
    int unsigned seed;
    void'($value$plusargs("TEST=%s", test_name));
    if ($test$plusargs("VERBOSE")) verbose = 1'b1;
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    $display("test %s, build %0d", test_name, BUILD);
    case (test_name)
      "lock_track_m200k": test_lock_track(-200.0e3, 3599, 3344);
      "lock_track_m100k": test_lock_track(-100.0e3, 240, 221);
      "lock_track_0": test_lock_track(0.0, 880, 749);
      "lock_track_p100k": test_lock_track(100.0e3, 3599, 3344);
      "lock_track_p200k": test_lock_track(200.0e3, 240, 221);
      "lock_mod_d3": test_lock_mod_d3();
      "lock_low_snr": test_lock_low_snr();
      "bw_commit_ramp": test_bw_commit_ramp();
      "reset_core": test_reset_core();
      "reset_apb": test_reset_apb();
      "reset_commit_race": test_reset_commit_race();
      "coh_switch": test_coh_switch();
      "agc_step": test_agc_step();
      "sfdr_carrier": test_sfdr(1'b0);
      "sfdr_tm": test_sfdr(1'b1);
      "regs_top": test_regs_top();
      "phase_err_short": test_phase_err_short();
      "acq_lock_0": test_acq_lock(0.0, 10.0e3);
      "acq_lock_p100k": test_acq_lock(100.0e3, 10.0e3);
      "acq_lock_m100k": test_acq_lock(-100.0e3, -10.0e3);
      "acq_lock_p195k": test_acq_lock(195.0e3, 10.0e3);
      "acq_lock_m195k": test_acq_lock(-195.0e3, -10.0e3);
      "acq_reacquire": test_acq_reacquire();
      "acq_noise_top": test_acq_noise_top();
      "review_narrow_reacq": test_review_narrow_reacq();
      "review_false_lock_idle": test_review_false_lock_idle();
      "review_commit_disable": test_review_commit_disable();
      "review_reset_assert": test_review_reset_assert();
`ifdef RBX_RNG_TESTS
      "rng_delay_m200k_2m": test_rng_delay(-200.0e3, 2.0e6);
      "rng_delay_m100k_2m": test_rng_delay(-100.0e3, 2.0e6);
      "rng_delay_0_2m": test_rng_delay(0.0, 2.0e6);
      "rng_delay_p100k_2m": test_rng_delay(100.0e3, 2.0e6);
      "rng_delay_p200k_2m": test_rng_delay(200.0e3, 2.0e6);
      "rng_delay_0_1m": test_rng_delay(0.0, 1.0e6);
      "rng_delay_0_500k": test_rng_delay(0.0, 500.0e3);
      "rng_delay_0_100k": test_rng_delay(0.0, 100.0e3);
      "rng_delay_m200k_1m": test_rng_delay(-200.0e3, 1.0e6);
      "rng_delay_m200k_500k": test_rng_delay(-200.0e3, 500.0e3);
      "rng_delay_m200k_100k": test_rng_delay(-200.0e3, 100.0e3);
      "rng_delay_m100k_1m": test_rng_delay(-100.0e3, 1.0e6);
      "rng_delay_m100k_500k": test_rng_delay(-100.0e3, 500.0e3);
      "rng_delay_m100k_100k": test_rng_delay(-100.0e3, 100.0e3);
      "rng_delay_p100k_1m": test_rng_delay(100.0e3, 1.0e6);
      "rng_delay_p100k_500k": test_rng_delay(100.0e3, 500.0e3);
      "rng_delay_p100k_100k": test_rng_delay(100.0e3, 100.0e3);
      "rng_delay_p200k_1m": test_rng_delay(200.0e3, 1.0e6);
      "rng_delay_p200k_500k": test_rng_delay(200.0e3, 500.0e3);
      "rng_delay_p200k_100k": test_rng_delay(200.0e3, 100.0e3);
      "rng_phase_sweep": test_rng_phase_sweep();
      "rng_code_acq": test_rng_code_acq();
      "rng_noise": test_rng_noise();
      "rng_wrap": test_rng_wrap();
      "rng_loss": test_rng_loss();
      "rng_coh_switch": test_rng_coh_switch();
`endif
      default: fail("unknown test name");
    endcase
    finish_test();
  end

endmodule
