// Unit testbench of rbx_acq: detection, accumulation, full scale, failures, restarts and commits
`timescale 1ns / 1ps
module tb_acq;

  `include "rbx_acq_regs.vh"

  localparam real HALF_PERIOD = 7.8125;
  localparam real PI = 3.14159265358979323846;
  localparam real SAMPLE_RATE = 500.0e3;
  localparam real BIN_HZ = SAMPLE_RATE / 1024.0;
  localparam int SPACING = RBX_ACQ_MIN_SPACING;
  localparam int BLOCK_CLOCKS = 1024 * SPACING;
  localparam int SEARCH_CLOCKS = 22218;
  localparam int NCFG = RBX_ACQ_NCFG;
  localparam int NSTAT = RBX_ACQ_NSTAT;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #(HALF_PERIOD) clk = ~clk;

  // configuration interface, modelled on the register file
  logic [32*NCFG-1:0] cfg_shadow = RBX_ACQ_CFG_RESET;
  logic [32*NCFG-1:0] cfg_committed = RBX_ACQ_CFG_RESET;
  logic cfg_reload = 1'b0;
  logic cfg_pending = 1'b0;
  wire cfg_ack;
  wire [32*NSTAT-1:0] stat_data;

  always @(posedge clk) begin
    if (cfg_ack) begin
      cfg_committed <= cfg_shadow;
      cfg_pending   <= 1'b0;
    end
  end

  // sample source
  logic acq_valid = 1'b0;
  logic [15:0] acq_i = '0;
  logic [15:0] acq_q = '0;
  logic acq_start = 1'b0;
  wire acq_done;
  wire acq_found;
  wire [39:0] acq_freq;
  wire evt_done;
  wire evt_fail;

  rbx_acq dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_shadow(cfg_shadow),
      .cfg_committed(cfg_committed),
      .cfg_reload(cfg_reload),
      .cfg_pending(cfg_pending),
      .cfg_ack(cfg_ack),
      .stat_data(stat_data),
      .acq_valid(acq_valid),
      .acq_i(acq_i),
      .acq_q(acq_q),
      .acq_start(acq_start),
      .acq_done(acq_done),
      .acq_found(acq_found),
      .acq_freq(acq_freq),
      .evt_done(evt_done),
      .evt_fail(evt_fail)
  );

  // watchdog
  int watchdog_limit = 2_000_000;
  longint cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) begin
      $display("TEST FAILED: acq: watchdog after %0d clocks", watchdog_limit);
      $fatal(1, "watchdog");
    end
  end

  // signal: tone with a frequency ramp plus complex Gaussian noise
  real sig_amp = 0.0;
  real sig_freq = 0.0;
  real sig_rate = 0.0;
  real noise_sigma = 0.0;
  real sig_offset = 0.0;
  longint sig_origin = 0;
  longint sample_count = 0;
  int strobe_phase = 0;

  function automatic real gauss();
    real u1 = (real'($urandom_range(32'hFFFF_FFFE)) + 1.0) / 4294967296.0;
    real u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  function automatic logic [15:0] to_word(real value);
    int v = $rtoi(value >= 0.0 ? value + 0.5 : value - 0.5);
    if (v > 32767) v = 32767;
    if (v < -32768) v = -32768;
    return 16'(v);
  endfunction

  always @(posedge clk) begin
    acq_valid <= 1'b0;
    if (strobe_phase == SPACING - 1) begin
      automatic real t = real'(sample_count - sig_origin) / SAMPLE_RATE;
      automatic real arg = 2.0 * PI * (sig_freq * t + 0.5 * sig_rate * t * t);
      strobe_phase <= 0;
      acq_valid <= 1'b1;
      acq_i <= to_word(sig_amp * $cos(arg) + sig_offset + noise_sigma * gauss());
      acq_q <= to_word(sig_amp * $sin(arg) + sig_offset + noise_sigma * gauss());
      sample_count <= sample_count + 1;
    end else begin
      strobe_phase <= strobe_phase + 1;
    end
  end

  // result monitor
  int done_count = 0;
  int found_count = 0;
  int fail_events = 0;
  int done_events = 0;
  logic last_found;
  int last_bin;
  longint last_done_cycle;

  always @(negedge clk) begin
    if (rst_n && acq_done) begin
      done_count++;
      last_found = acq_found;
      last_bin = int'($signed(acq_freq[39:23]));
      last_done_cycle = cycle;
      if (acq_found) found_count++;
      if (acq_freq[22:0] != 23'd0) note_failure("acq_freq is not a multiple of 2^23");
    end
    if (rst_n && evt_done) done_events++;
    if (rst_n && evt_fail) fail_events++;
  end

  int failures = 0;
  string fail_reason = "";

  task automatic note_failure(string reason);
    failures++;
    if (fail_reason == "") fail_reason = reason;
    $display("  mismatch at clock %0d: %s", cycle, reason);
  endtask

  function automatic logic [31:0] stat_word(int index);
    return stat_data[32*index+:32];
  endfunction

  // configuration
  function automatic logic [32*NCFG-1:0] make_cfg(bit en, bit cont, bit retry, int blocks,
                                                  real threshold);
    logic [32*NCFG-1:0] value = '0;
    value[32*RBX_ACQ_W_CTRL+RBX_ACQ_CTRL_EN] = en;
    value[32*RBX_ACQ_W_CTRL+RBX_ACQ_CTRL_CONT] = cont;
    value[32*RBX_ACQ_W_CTRL+RBX_ACQ_CTRL_RETRY] = retry;
    value[32*RBX_ACQ_W_BLOCKS+:4] = 4'(blocks - 1);
    value[32*RBX_ACQ_W_THRESH+:16] = 16'($rtoi(threshold * 256.0));
    return value;
  endfunction

  // write the shadow and raise pending; returns the clocks to the acknowledge
  task automatic commit(logic [32*NCFG-1:0] value, output int wait_clocks);
    @(negedge clk);
    cfg_shadow  = value;
    cfg_pending = 1'b1;
    wait_clocks = 0;
    while (cfg_pending) begin
      @(negedge clk);
      wait_clocks++;
    end
  endtask

  task automatic commit_now(logic [32*NCFG-1:0] value);
    int wait_clocks;
    commit(value, wait_clocks);
    if (wait_clocks != 1) note_failure($sformatf("idle commit took %0d clocks", wait_clocks));
  endtask

  task automatic pulse_start();
    @(negedge clk);
    acq_start = 1'b1;
    @(negedge clk);
    acq_start = 1'b0;
  endtask

  task automatic set_signal(real amp, real freq, real rate, real sigma);
    @(negedge clk);
    sig_amp = amp;
    sig_freq = freq;
    sig_rate = rate;
    noise_sigma = sigma;
    sig_origin = sample_count;
  endtask

  task automatic wait_done(int blocks);
    int count_at_entry = done_count;
    longint limit = cycle + longint'(blocks + 2) * BLOCK_CLOCKS + 2 * SEARCH_CLOCKS;
    while (done_count == count_at_entry && cycle < limit) @(negedge clk);
    if (done_count == count_at_entry) note_failure("no acq_done");
  endtask

  // one search with a tone; expect a detection at the given bin
  task automatic expect_tone(string label, int blocks, real threshold, real amp, real freq,
                             real rate, real sigma, int expect_bin, int tolerance);
    int wait_clocks;
    int peak_bin;
    commit(make_cfg(1'b1, 1'b0, 1'b0, blocks, threshold), wait_clocks);
    set_signal(amp, freq, rate, sigma);
    pulse_start();
    wait_done(blocks);
    peak_bin = int'($signed(stat_word(RBX_ACQ_S_PEAK_BIN)));
    $display("  %s: found %0d, bin %0d (expected %0d), peak %0d, noise total %0d", label,
             last_found, last_bin, expect_bin, stat_word(RBX_ACQ_S_PEAK_POWER), {
             stat_word(RBX_ACQ_S_NOISE_HI), stat_word(RBX_ACQ_S_NOISE_LO)});
    if (!last_found) note_failure($sformatf("%s: not found", label));
    if (last_bin > expect_bin + tolerance || last_bin < expect_bin - tolerance)
      note_failure($sformatf("%s: bin %0d, expected %0d", label, last_bin, expect_bin));
    if (peak_bin != last_bin)
      note_failure($sformatf("%s: status bin %0d against %0d", label, peak_bin, last_bin));
    if (stat_word(RBX_ACQ_S_STATE) [RBX_ACQ_STATE_BLOCKS_LSB+:5] != 5'(blocks))
      note_failure(
          $sformatf(
          "%s: block count %0d", label, stat_word(RBX_ACQ_S_STATE) [RBX_ACQ_STATE_BLOCKS_LSB+:5]));
  endtask

  // noise total and peak level against the signal model
  task automatic check_levels(string label, int blocks, real amp, real sigma, real peak_tolerance);
    real noise_bin = sigma * sigma / 8192.0;
    real noise_expect = blocks * 820.0 * noise_bin;
    real peak_expect = blocks * (amp * amp / 16.0 + noise_bin);
    real noise_seen = real'({stat_word(RBX_ACQ_S_NOISE_HI), stat_word(RBX_ACQ_S_NOISE_LO)});
    real peak_seen = real'(stat_word(RBX_ACQ_S_PEAK_POWER));

    // 3.5 standard deviations of a mean over 820 * blocks exponential bins, plus 1 %
    real noise_tolerance = 0.01 + 3.5 / $sqrt(820.0 * blocks);
    if (noise_seen > (1.0 + noise_tolerance) * noise_expect || noise_seen < (1.0 - noise_tolerance) * noise_expect)
      note_failure($sformatf(
                   "%s: noise total %0.0f, expected %0.0f", label, noise_seen, noise_expect));
    if (peak_seen > (1.0 + peak_tolerance) * peak_expect || peak_seen < (1.0 - peak_tolerance) * peak_expect)
      note_failure($sformatf("%s: peak %0.0f, expected %0.0f", label, peak_seen, peak_expect));
  endtask

  task automatic scenario_detect();
    expect_tone("bin 102, 1 block", 1, 12.0, 2000.0, 102.0 * BIN_HZ, 0.0, 1500.0, 102, 0);
    check_levels("bin 102, 1 block", 1, 2000.0, 1500.0, 0.1);
    expect_tone("bin 410, 1 block", 1, 12.0, 2000.0, 410.0 * BIN_HZ, 0.0, 1500.0, 410, 0);
    check_levels("bin 410, 1 block", 1, 2000.0, 1500.0, 0.1);
    expect_tone("bin -410, 1 block", 1, 12.0, 2000.0, -410.0 * BIN_HZ, 0.0, 1500.0, -410, 0);
    expect_tone("+200 kHz, 1 block", 1, 12.0, 2000.0, 200.0e3, 0.0, 1500.0, 410, 0);
    expect_tone("-200 kHz, 1 block", 1, 12.0, 2000.0, -200.0e3, 0.0, 1500.0, -410, 0);
    expect_tone("bin 0, 1 block", 1, 12.0, 2000.0, 0.0, 0.0, 1500.0, 0, 0);
    expect_tone("-66.9 kHz, 1 block", 1, 12.0, 2000.0, -66.9e3, 0.0, 1500.0, -137, 0);
  endtask

  task automatic scenario_blocks16();
    // 10.6 dB per bin in one block: 16 blocks bring the peak far above a threshold of 4
    expect_tone("bin -250, 16 blocks", 16, 4.0, 300.0, -250.0 * BIN_HZ, 0.0, 2000.0, -250, 0);
    check_levels("bin -250, 16 blocks", 16, 300.0, 2000.0, 0.25);
    expect_tone("+200 kHz, 16 blocks", 16, 4.0, 300.0, 200.0e3, 0.0, 2000.0, 410, 0);
    expect_tone("bin -410, 16 blocks", 16, 4.0, 300.0, -410.0 * BIN_HZ, 0.0, 2000.0, -410, 0);
    // 10 kHz/s over 32.8 ms moves 328 Hz; the peak sits near the mean frequency
    expect_tone("ramp 10 kHz/s, 16 blocks", 16, 4.0, 300.0, -190.0e3, 10.0e3, 2000.0, $rtoi(
                (-190.0e3 + 10.0e3 * 0.016384) / BIN_HZ - 0.5), 1);
    expect_tone("ramp 10 kHz/s, 1 block", 1, 12.0, 2000.0, 150.0e3, 10.0e3, 1500.0, $rtoi(
                (150.0e3 + 10.0e3 * 0.001024) / BIN_HZ + 0.5), 1);
  endtask

  // Full-scale samples, where the halving into the sample RAM must keep the sign. A tone on a bin
  // and a DC offset in I and Q give exact expected values: A^2 / 16 at the tone bin and c^2 / 8 at
  // bin 0, which lies in the noise total. The tolerance is the error bound of the transform at the
  // largest word (23190), plus the input rounding (0.35 LSB per bin) and the power rounding.
  task automatic expect_fullscale(string label, real amp, int bin, real offset);
    real error_lsb = 7.08 + 0.71 + 0.35 + 5.21e-4 * (23190.0 + 20.0);
    real peak_expect = amp * amp / 16.0;
    real peak_margin = amp / 2.0 * error_lsb / 2.0 + error_lsb * error_lsb / 4.0 + 0.5;
    real dc_mag = $sqrt(0.5) * (offset >= 0.0 ? offset : -offset);
    real noise_expect = offset * offset / 8.0;
    real noise_margin = dc_mag * error_lsb / 2.0 + 820.0 * (error_lsb * error_lsb / 4.0 + 0.5);
    real peak_seen;
    real noise_seen;

    sig_offset = offset;
    expect_tone(label, 1, 12.0, amp, real'(bin) * BIN_HZ, 0.0, 0.0, bin, 0);
    sig_offset = 0.0;
    peak_seen  = real'(stat_word(RBX_ACQ_S_PEAK_POWER));
    noise_seen = real'({stat_word(RBX_ACQ_S_NOISE_HI), stat_word(RBX_ACQ_S_NOISE_LO)});
    $display("  %s: peak %0.0f against %0.0f +- %0.0f, noise total %0.0f against %0.0f +- %0.0f",
             label, peak_seen, peak_expect, peak_margin, noise_seen, noise_expect, noise_margin);
    if (peak_seen > peak_expect + peak_margin || peak_seen < peak_expect - peak_margin)
      note_failure($sformatf("%s: peak %0.0f, expected %0.0f", label, peak_seen, peak_expect));
    if (noise_seen > noise_expect + noise_margin || noise_seen < noise_expect - noise_margin)
      note_failure($sformatf(
                   "%s: noise total %0.0f, expected %0.0f", label, noise_seen, noise_expect));
  endtask

  task automatic scenario_fullscale();
    expect_fullscale("tone 32000, bin 77", 32000.0, 77, 0.0);
    expect_fullscale("tone 32000, bin -300", 32000.0, -300, 0.0);

    // only the negative half passes -16384, then only the positive half passes 16383
    expect_fullscale("tone 20000 on -12000, bin 200", 20000.0, 200, -12000.0);
    expect_fullscale("tone 20000 on +12000, bin -123", 20000.0, -123, 12000.0);
  endtask

  task automatic scenario_noise();
    int wait_clocks;
    int fails_before;
    longint second_start;

    // noise alone fails, and retries on its own
    commit(make_cfg(1'b1, 1'b0, 1'b1, 1, 12.0), wait_clocks);
    set_signal(0.0, 0.0, 0.0, 2000.0);
    pulse_start();
    wait_done(1);
    if (last_found) note_failure("noise alone reported a carrier");
    if (fail_events != 1) note_failure($sformatf("%0d fail events after one search", fail_events));
    repeat (4) @(negedge clk);
    if (stat_word(RBX_ACQ_S_STATE) [1:0] != RBX_ACQ_ST_SEARCH)
      note_failure("no retry after a failed search");
    wait_done(1);
    if (last_found || fail_events != 2) note_failure("retry did not fail again");

    // a commit during a search waits for its end, and the acknowledge falls on the acq_done edge
    commit(make_cfg(1'b1, 1'b0, 1'b0, 1, 12.0), wait_clocks);
    #1;
    if (wait_clocks < 100)
      note_failure($sformatf("commit during a search taken after %0d clocks", wait_clocks));
    if (last_done_cycle != cycle) note_failure("commit not taken on the acq_done edge");
    repeat (4) @(negedge clk);
    if (stat_word(RBX_ACQ_S_STATE) [1:0] != RBX_ACQ_ST_IDLE)
      note_failure("search went on without retry");
    if (fail_events != 3 || done_events != 0) note_failure("event count after the last failure");

    // a second acq_start restarts the search from an empty block
    commit_now(make_cfg(1'b1, 1'b0, 1'b0, 1, 12.0));
    set_signal(2000.0, 40.0 * BIN_HZ, 0.0, 1500.0);
    pulse_start();
    repeat (600 * SPACING) @(negedge clk);
    pulse_start();
    second_start = cycle;
    wait_done(1);
    if (last_done_cycle - second_start < BLOCK_CLOCKS)
      note_failure(
          $sformatf(
          "restart finished %0d clocks after the second start", last_done_cycle - second_start));
    if (!last_found || last_bin != 40) note_failure("restarted search missed bin 40");

    // continuous searching without acq_start
    commit_now(make_cfg(1'b1, 1'b1, 1'b0, 1, 12.0));
    fails_before = done_count;
    wait_done(1);
    wait_done(1);
    if (done_count - fails_before != 2 || last_bin != 40)
      note_failure("continuous mode did not repeat");

    // disabling in mid-search is taken at once and ends quietly
    repeat (300 * SPACING) @(negedge clk);
    fails_before = done_count;
    commit_now(make_cfg(1'b0, 1'b1, 1'b0, 1, 12.0));
    repeat (2 * BLOCK_CLOCKS) @(negedge clk);
    if (done_count != fails_before) note_failure("acq_done while disabled");
    if (stat_word(RBX_ACQ_S_STATE) [2:0] != 3'd0) note_failure("not idle after disable");

    // acq_start while disabled is ignored
    pulse_start();
    repeat (BLOCK_CLOCKS + SEARCH_CLOCKS) @(negedge clk);
    if (done_count != fails_before) note_failure("search ran while disabled");

    // core reset in mid-search with a commit pending, then the reload of the committed copy
    commit_now(make_cfg(1'b1, 1'b0, 1'b0, 1, 12.0));
    pulse_start();
    repeat (500 * SPACING) @(negedge clk);
    cfg_shadow = make_cfg(1'b1, 1'b0, 1'b0, 2, 12.0);
    cfg_pending = 1'b1;
    rst_n = 1'b0;
    repeat (SPACING * 4) begin
      @(negedge clk);
      if (cfg_ack || acq_done || evt_done || evt_fail) note_failure("output active in reset");
      if (stat_data != '0) note_failure("status not zero in reset");
    end
    rst_n = 1'b1;
    cfg_reload = 1'b1;
    #1;
    if (cfg_ack) note_failure("acknowledge in the reload clock");
    @(negedge clk);
    cfg_reload = 1'b0;
    #1;
    if (!cfg_ack) note_failure("pending commit not taken on the clock after the reload");
    @(negedge clk);
    fails_before = done_count;
    pulse_start();
    wait_done(2);
    if (done_count != fails_before + 1 || !last_found || last_bin != 40)
      note_failure("no search after reset");
    if (stat_word(RBX_ACQ_S_STATE) [RBX_ACQ_STATE_BLOCKS_LSB+:5] != 5'd2)
      note_failure("commit taken after reset was not used");
  endtask

  initial begin
    string scenario;
    int seed_value;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "detect";
    if (!$value$plusargs("seed=%d", seed_value)) seed_value = 1;
    void'($urandom(seed_value));

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    cfg_reload = 1'b1;
    @(negedge clk);
    cfg_reload = 1'b0;
    repeat (3) @(negedge clk);

    case (scenario)
      "detect": begin
        watchdog_limit = 600_000;
        scenario_detect();
      end
      "blocks16": begin
        watchdog_limit = 3_000_000;
        scenario_blocks16();
      end
      "noise": begin
        watchdog_limit = 800_000;
        scenario_noise();
      end
      "fullscale": begin
        watchdog_limit = 400_000;
        scenario_fullscale();
      end
      default: note_failure($sformatf("unknown scenario %s", scenario));
    endcase

    $display("  length: %0d clocks", cycle);
    if (failures == 0) begin
      $display("TEST PASSED: acq_%s", scenario);
      $finish;
    end else begin
      $display("TEST FAILED: acq_%s: %s", scenario, fail_reason);
      $fatal(1, "acq failed");
    end
  end

endmodule
