// AGC loop with a VGA model: settling after a 20 dB step and compensation of analog steps
// About 215,000 clocks.
module tb_agc_loop;

  `include "rbx_defs.vh"
  `include "rbx_agc_regs.vh"

  localparam real PI = 3.141592653589793;
  localparam integer WATCHDOG = 400000;

  // VGA model: 0.5 dB per LSB, 0 dB at word 120, seen DELAY clocks after agc_gain changes
  localparam integer INIT_WORD = 120;
  localparam real STEP_DB = 0.5;
  localparam integer VGA_DELAY = 100;
  localparam integer WINDOW = 5;
  localparam integer SHIFT = 1;
  localparam real TARGET = 4096.0;
  localparam integer FS_THRESHOLD = 4;
  localparam real ATTACK_DB = 12.0;

  // stated figures (doc/numerics/agc.rst)
  localparam real SETTLE_US = 60.0;
  localparam real SETTLE_DB = 1.0;
  localparam real FINAL_DB = 0.1;
  localparam real STEP_TOL_DB = 0.1;
  localparam integer MIN_WORD_CHANGES = 10;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg [32*RBX_AGC_NCFG-1:0] cfg_shadow = '0;
  reg [32*RBX_AGC_NCFG-1:0] cfg_committed = '0;
  reg cfg_reload = 1'b0;
  reg cfg_pending = 1'b0;
  wire cfg_ack;
  wire [32*RBX_AGC_NSTAT-1:0] stat_data;
  reg ddc_valid = 1'b0;
  reg signed [15:0] ddc_i = '0;
  reg signed [15:0] ddc_q = '0;
  reg ddc_fullscale = 1'b0;
  wire agc_valid;
  wire signed [15:0] agc_i;
  wire signed [15:0] agc_q;
  wire [7:0] agc_gain;
  wire evt_fullscale;
  wire evt_sat;

  rbx_agc #(
      .NCFG (RBX_AGC_NCFG),
      .NSTAT(RBX_AGC_NSTAT)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_shadow(cfg_shadow),
      .cfg_committed(cfg_committed),
      .cfg_reload(cfg_reload),
      .cfg_pending(cfg_pending),
      .cfg_ack(cfg_ack),
      .stat_data(stat_data),
      .ddc_valid(ddc_valid),
      .ddc_i(ddc_i),
      .ddc_q(ddc_q),
      .ddc_fullscale(ddc_fullscale),
      .agc_valid(agc_valid),
      .agc_i(agc_i),
      .agc_q(agc_q),
      .agc_gain(agc_gain),
      .evt_fullscale(evt_fullscale),
      .evt_sat(evt_sat)
  );

  always #8 clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED: agc_loop: watchdog after %0d clocks", WATCHDOG);
      $fatal(1, "watchdog");
    end
  end

  task automatic fail(input string reason);
    $display("TEST FAILED: agc_loop: %s", reason);
    $fatal(1, "%s", reason);
  endtask

  function automatic real db(input real x);
    return 20.0 * $log10(x);
  endfunction

  function automatic real fabs(input real x);
    return (x < 0.0) ? -x : x;
  endfunction

  // agc_gain as read at each clock, for the VGA delay
  int gain_history[1024];
  always @(posedge clk) gain_history[cycle%1024] <= agc_gain;

  // VGA, ADC and DDC model: a tone of amplitude input_amp times the delayed VGA gain
  real input_amp = 1024.0;
  real tone_phase = 0.0;
  int  div = 0;
  int  model_delay = VGA_DELAY;

  always @(posedge clk) begin
    real amp, vi, vq;
    int word;
    div <= (div + 1) % RBX_STROBE_DIV;
    ddc_valid <= (div == 2);
    if (div == 2) begin
      // this sample is high in the clock after this edge, so take the word seen
      // model_delay clocks before that clock
      word = (cycle > model_delay) ? gain_history[(cycle-model_delay+1)%1024] : INIT_WORD;
      amp  = input_amp * $pow(10.0, STEP_DB * real'(word - INIT_WORD) / 20.0);
      vi   = amp * $cos(tone_phase);
      vq   = amp * $sin(tone_phase);
      if (vi > 32767.0) vi = 32767.0;
      if (vi < -32768.0) vi = -32768.0;
      if (vq > 32767.0) vq = 32767.0;
      if (vq < -32768.0) vq = -32768.0;
      ddc_i <= 16'(int'($floor(vi + 0.5)));
      ddc_q <= 16'(int'($floor(vq + 0.5)));
      // the DDC gain is two, so the ADC is at full scale from 2 x 8191 at the output
      ddc_fullscale <= (amp >= 2.0 * 8191.0);
      tone_phase = tone_phase + 2.0 * PI * 0.0371;
      if (tone_phase > 2.0 * PI) tone_phase = tone_phase - 2.0 * PI;
    end
  end

  // output amplitude and sample-to-sample steps
  real out_db = -200.0;
  real last_db = -200.0;
  real worst_step = 0.0;
  bit  watch_steps = 0;
  int  word_changes = 0;
  int  last_word = INIT_WORD;

  bit  sat_seen = 0;
  always @(posedge clk) if (rst_n && evt_sat) sat_seen <= 1'b1;

  always @(posedge clk) begin
    real mag;
    if (agc_valid) begin
      mag = $sqrt(real'(agc_i) * real'(agc_i) + real'(agc_q) * real'(agc_q));
      out_db = db(mag / TARGET + 1.0e-9);
      if (watch_steps && fabs(out_db - last_db) > worst_step) worst_step = fabs(out_db - last_db);
      last_db = out_db;
    end
    if (agc_gain != last_word) begin
      if (watch_steps) word_changes++;
      last_word = agc_gain;
    end
  end

  // dB register to log2 with 16 fraction bits, as the numerics give it: the conversion constant
  // held with 19 fraction bits, then convergent rounding of the product
  function automatic longint db_to_log2(input longint db_word, input int frac_bits);
    longint scale, product, drop, floor_part, rest, half;
    scale = longint'($floor(1.0 / (20.0 * $log10(2.0)) * real'(1 << 19) + 0.5));
    product = db_word * scale;
    drop = frac_bits + 19 - RBX_AGC_GAIN_FRAC;
    floor_part = product >>> drop;
    rest = product - (floor_part <<< drop);
    half = longint'(1) <<< (drop - 1);
    if (rest > half || (rest == half && floor_part[0])) floor_part++;
    return floor_part;
  endfunction

  task automatic wait_us(input real us);
    repeat (int'(us * 64.0)) @(posedge clk);
  endtask

  task automatic commit();
    cfg_pending <= 1'b1;
    @(posedge clk);
    while (!cfg_ack) @(posedge clk);
    cfg_pending <= 1'b0;
    cfg_committed = cfg_shadow;
  endtask

  task automatic ramp(input real from_amp, input real to_amp, input real us);
    int steps;
    steps = int'(us * 8.0);
    for (int k = 0; k <= steps; k++) begin
      input_amp = from_amp * $pow(to_amp / from_amp, real'(k) / real'(steps));
      repeat (8) @(posedge clk);
    end
  endtask

  real settle_us;
  real mean_db;

  initial begin
    longint step_cycle;
    longint last_outside;
    longint top_gain;
    int n;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    cfg_committed[32*RBX_AGC_W_INIT+:8] = INIT_WORD;
    cfg_shadow = cfg_committed;
    @(posedge clk);
    cfg_reload <= 1'b1;
    @(posedge clk);
    cfg_reload <= 1'b0;

    cfg_shadow[32*RBX_AGC_W_CTRL+RBX_AGC_CTRL_EN] = 1'b1;
    cfg_shadow[32*RBX_AGC_W_LOOP+RBX_AGC_LOOP_WINDOW_LSB+:4] = WINDOW;
    cfg_shadow[32*RBX_AGC_W_LOOP+RBX_AGC_LOOP_SHIFT_LSB+:4] = SHIFT;
    cfg_shadow[32*RBX_AGC_W_SETPOINT+:16] = 16'(int'(1024.0 * 2.0 * $ln(TARGET) / $ln(2.0)));
    cfg_shadow[32*RBX_AGC_W_STEP+:16] = 16'(int'(STEP_DB * 4096.0));
    cfg_shadow[32*RBX_AGC_W_DELAY+:12] = VGA_DELAY;
    cfg_shadow[32*RBX_AGC_W_FS_THRESHOLD+:16] = FS_THRESHOLD;
    cfg_shadow[32*RBX_AGC_W_ATTACK+:16] = 16'(int'(ATTACK_DB * 1024.0));
    commit();

    // first lock from 12 dB below the setpoint
    wait_us(150.0);
    if (fabs(out_db) > FINAL_DB) fail("loop did not reach the setpoint");
    $display("locked at word %0d, output %0.3f dB from target", agc_gain, out_db);

    // 20 dB step up: the ADC clips, fast attack, then the loop
    step_cycle = cycle;
    last_outside = cycle;
    input_amp = input_amp * 10.0;
    while (cycle - step_cycle < 64 * 200) begin
      @(posedge clk);
      if (agc_valid && fabs(out_db) > SETTLE_DB) last_outside = cycle;
    end
    settle_us = real'(last_outside - step_cycle) / 64.0;
    mean_db = 0.0;
    n = 0;
    while (n < 256) begin
      @(posedge clk);
      if (agc_valid) begin
        mean_db += out_db / 256.0;
        n++;
      end
    end
    $display("20 dB step: within %0.1f dB after %0.2f us, then %0.3f dB from target, word %0d",
             SETTLE_DB, settle_us, mean_db, agc_gain);
    if (settle_us > SETTLE_US) fail("settling after the 20 dB step too slow");
    if (fabs(mean_db) > FINAL_DB) fail("final level after the 20 dB step off");
    if (!stat_data[32*RBX_AGC_S_STATE+RBX_AGC_STATE_RUN]) fail("loop not running");

    // slow ramps: the analog word moves, the output must not step
    watch_steps = 1;
    ramp(input_amp, input_amp * 2.0, 1000.0);
    ramp(input_amp, input_amp / 2.0, 1000.0);
    watch_steps = 0;
    $display("ramps: %0d word changes, largest output step %0.4f dB", word_changes, worst_step);
    if (word_changes < MIN_WORD_CHANGES) fail("too few analog word changes in the ramps");
    if (worst_step > STEP_TOL_DB) fail("output stepped when the analog word changed");

    // the same ramp with the compensation one sample late must show the steps
    cfg_shadow[32*RBX_AGC_W_DELAY+:12] = VGA_DELAY + 8;
    commit();
    worst_step   = 0.0;
    word_changes = 0;
    watch_steps  = 1;
    ramp(input_amp, input_amp * 2.0, 500.0);
    watch_steps = 0;
    $display("late compensation: %0d word changes, largest output step %0.4f dB", word_changes,
             worst_step);
    if (worst_step < 0.3) fail("a late compensation went unseen");

    // core reset in mid-traffic, then a reload of the committed copy restarts from the initial word
    rst_n <= 1'b0;
    cfg_pending <= 1'b1;
    repeat (5) begin
      @(posedge clk);
      #1;
      if (cfg_ack || agc_valid || evt_sat || evt_fullscale) fail("activity while in reset");
    end
    cfg_pending <= 1'b0;
    rst_n <= 1'b1;
    @(posedge clk);
    cfg_reload <= 1'b1;
    @(posedge clk);
    cfg_reload <= 1'b0;
    @(posedge clk);
    #1;
    if (agc_gain != INIT_WORD) fail("agc_gain not at the initial word after reset");
    model_delay = VGA_DELAY + 8;
    wait_us(150.0);
    if (fabs(out_db) > FINAL_DB) fail("loop did not lock again after reset");
    $display("after reset: locked again at word %0d, %0.3f dB from target", agc_gain, out_db);

    if (sat_seen) fail("unexpected saturation event");

    // a signal far too weak: the word runs to 255 and the total gain clamps
    input_amp = 0.05;
    wait_us(100.0);
    if (!sat_seen) fail("no saturation event at the top of the gain range");
    if (agc_gain != 8'd255) fail("word not at 255 for a weak signal");
    if (!stat_data[32*RBX_AGC_S_STATE+RBX_AGC_STATE_WORD_LIMIT] ||
        !stat_data[32*RBX_AGC_S_STATE+RBX_AGC_STATE_DIGITAL_LIMIT] ||
        !stat_data[32*RBX_AGC_S_STATE+RBX_AGC_STATE_GAIN_LIMIT])
      fail("limit bits not set at the top of the gain range");
    // top of the range: 255 steps plus 4, less one LSB
    top_gain =
        255 * db_to_log2(longint'(STEP_DB * 4096.0), 12) + (longint'(4) <<< RBX_AGC_GAIN_FRAC) - 1;
    if ($signed(stat_data[32*RBX_AGC_S_TOTAL_GAIN+:32]) != top_gain) begin
      $display("total gain %0d, expected %0d", $signed(stat_data[32*RBX_AGC_S_TOTAL_GAIN+:32]),
               top_gain);
      fail("total gain not clamped at the top");
    end

    // a signal far too strong: repeated fast attacks down to the bottom of the range
    sat_seen  = 0;
    input_amp = 1.0e9;
    wait_us(200.0);
    if (!sat_seen) fail("no saturation event at the bottom of the gain range");
    if (agc_gain != 8'd0) fail("word not at 0 for a strong signal");
    if ($signed(stat_data[32*RBX_AGC_S_TOTAL_GAIN+:32]) != -(4 <<< 16))
      fail("total gain not clamped at the bottom");
    $display("gain range: clamps at word 255 and at word 0 seen");
    $display("test length %0d clocks", cycle);
    $display("TEST PASSED: agc_loop");
    $finish;
  end

endmodule
