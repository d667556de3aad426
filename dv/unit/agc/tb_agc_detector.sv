// Log2 power detector accuracy of rbx_agc against real log2, and the disabled pass-through
// About 200,000 clocks.
module tb_agc_detector;

  `include "rbx_defs.vh"
  `include "rbx_agc_regs.vh"

  localparam real PI = 3.141592653589793;
  localparam integer LEVELS = 300;
  localparam integer WATCHDOG = 400000;
  // stated bound (doc/numerics/agc.rst): table step 0.0028 plus table rounding 0.0005, log2 units
  localparam real LOG_TOL = 0.0035;
  localparam integer INIT_WORD = 77;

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
      $display("TEST FAILED: agc_detector: watchdog after %0d clocks", WATCHDOG);
      $fatal(1, "watchdog");
    end
  end

  task automatic fail(input string reason);
    $display("TEST FAILED: agc_detector: %s", reason);
    $fatal(1, "%s", reason);
  endtask

  // stream source: a constant pair or a tone at 1/8 of the sample rate, noise between strobes
  int  src_i = 0;
  int  src_q = 0;
  real tone_amp = 0.0;
  int  tone_index = 0;
  int  tone_period = 8;
  int  div = 0;

  always @(posedge clk) begin
    div <= (div + 1) % RBX_STROBE_DIV;
    ddc_valid <= (div == 5);
    if (div == 5) begin
      if (tone_amp > 0.0) begin
        ddc_i <= 16'(int'($floor(tone_amp * $cos(2.0 * PI * tone_index / tone_period) + 0.5)));
        ddc_q <= 16'(int'($floor(tone_amp * $sin(2.0 * PI * tone_index / tone_period) + 0.5)));
        tone_index <= (tone_index + 1) % tone_period;
      end else begin
        ddc_i <= 16'(src_i);
        ddc_q <= 16'(src_q);
      end
    end else begin
      // the stream is only valid with its strobe, so keep the lines busy in between
      ddc_i <= 16'($urandom);
      ddc_q <= 16'($urandom);
    end
  end

  // pass-through model for the disabled check
  int sent_i[$];
  int sent_q[$];
  bit check_pass = 0;
  int passed = 0;
  always @(posedge clk) begin
    if (ddc_valid && check_pass) begin
      sent_i.push_back(ddc_i);
      sent_q.push_back(ddc_q);
    end
    if (agc_valid && check_pass && sent_i.size() > 0) begin
      int ei, eq;
      ei = sent_i.pop_front();
      eq = sent_q.pop_front();
      if (agc_i != ei || agc_q != eq) fail("disabled unit does not pass samples unchanged");
      passed++;
    end
  end

  // latency: agc_valid follows ddc_valid by a fixed number of clocks
  longint last_in = 0;
  always @(posedge clk) begin
    if (ddc_valid) last_in <= cycle;
    if (agc_valid && rst_n && cycle > 20 && cycle - last_in != 5) fail("latency is not 5 clocks");
  end

  real worst = 0.0;

  function automatic real fabs(input real x);
    return (x < 0.0) ? -x : x;
  endfunction

  function automatic real read_power();
    return real'($signed(stat_data[32*RBX_AGC_S_POWER+:32])) / 1024.0;
  endfunction

  task automatic check_level(input real expected, input string what,
                             input real tolerance = LOG_TOL);
    real got;
    // three windows of 2^3 samples: one to flush the old level, one to measure, one spare
    repeat (3 * 64 + 16) @(posedge clk);
    got = read_power();
    if (fabs(got - expected) > tolerance) begin
      $display("%s: log2 power %0.5f, expected %0.5f", what, got, expected);
      fail("log2 power off");
    end
    if (fabs(got - expected) > worst) worst = fabs(got - expected);
  endtask

  task automatic commit_now();
    cfg_pending <= 1'b1;
    @(posedge clk);
    while (!cfg_ack) @(posedge clk);
    cfg_pending <= 1'b0;
    cfg_committed = cfg_shadow;
    @(posedge clk);
  endtask

  initial begin
    real p;
    int  mag;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // disabled: unity gain, initial word on agc_gain
    cfg_committed[32*RBX_AGC_W_INIT+:8] = INIT_WORD;
    cfg_shadow = cfg_committed;
    @(posedge clk);
    cfg_reload <= 1'b1;
    @(posedge clk);
    cfg_reload <= 1'b0;
    check_pass = 1;
    for (int k = 0; k < 200; k++) begin
      src_i = $urandom_range(65535) - 32768;
      src_q = $urandom_range(65535) - 32768;
      repeat (8) @(posedge clk);
    end
    check_pass = 0;
    repeat (16) @(posedge clk);
    if (passed < 190) fail("too few samples checked in pass-through");
    if (agc_gain != INIT_WORD) fail("agc_gain is not the initial word when disabled");

    // enable frozen at the initial word: the digital gain is exactly one
    cfg_shadow[32*RBX_AGC_W_CTRL+RBX_AGC_CTRL_EN] = 1'b1;
    cfg_shadow[32*RBX_AGC_W_CTRL+RBX_AGC_CTRL_FREEZE] = 1'b1;
    cfg_shadow[32*RBX_AGC_W_LOOP+:4] = 4'd3;
    cfg_shadow[32*RBX_AGC_W_STEP+:16] = 16'd2048;
    cfg_pending <= 1'b1;
    #1;
    if (!cfg_ack) fail("commit to a disabled unit not taken on the next clock");
    @(posedge clk);
    cfg_pending <= 1'b0;
    cfg_committed = cfg_shadow;

    // constant pairs over the whole range
    for (int k = 0; k < LEVELS; k++) begin
      case (k)
        0: begin
          src_i = 1;
          src_q = 0;
        end
        1: begin
          src_i = -32768;
          src_q = -32768;
        end
        2: begin
          src_i = 32767;
          src_q = 0;
        end
        default: begin
          mag   = 1 << $urandom_range(15);
          src_i = $urandom_range(mag) - mag / 2;
          src_q = $urandom_range(mag) - mag / 2;
          if (src_i == 0 && src_q == 0) src_i = 3;
        end
      endcase
      p = real'(src_i) * real'(src_i) + real'(src_q) * real'(src_q);
      check_level($ln(p) / $ln(2.0), $sformatf("pair %0d %0d", src_i, src_q));
    end

    // tones with a period of eight samples
    for (int k = 0; k < 20; k++) begin
      tone_amp = 100.0 + real'($urandom_range(32000));
      p = 0.0;
      for (int n = 0; n < 8; n++) begin
        real a, b;
        a = $floor(tone_amp * $cos(2.0 * PI * n / 8.0) + 0.5);
        b = $floor(tone_amp * $sin(2.0 * PI * n / 8.0) + 0.5);
        p += (a * a + b * b) / 8.0;
      end
      check_level($ln(p) / $ln(2.0), $sformatf("tone %0.1f", tone_amp));
    end

    // tones with a period of 37 samples: I^2 + Q^2 stays at A^2 while I^2 and Q^2 alone change
    // from window to window, so pairing I with the Q of another sample shows up. Rounding the tone
    // moves the power of a sample by up to 1.5 A, which the extra tolerance covers.
    tone_period = 37;
    tone_index  = 0;
    for (int k = 0; k < 16; k++) begin
      tone_amp = 16000.0 + real'($urandom_range(16000));
      p = 0.0;
      for (int n = 0; n < 37; n++) begin
        real a, b;
        a = $floor(tone_amp * $cos(2.0 * PI * n / 37.0) + 0.5);
        b = $floor(tone_amp * $sin(2.0 * PI * n / 37.0) + 0.5);
        p += (a * a + b * b) / 37.0;
      end
      check_level($ln(p) / $ln(2.0), $sformatf("tone %0.1f, period 37", tone_amp),
                  LOG_TOL + 0.0002);
    end
    tone_period = 8;

    if (agc_gain != INIT_WORD) fail("frozen loop moved the analog word");
    if (evt_sat) fail("unexpected saturation event");
    $display("worst log2 error %0.5f (bound %0.4f) over %0d levels", worst, LOG_TOL, LEVELS + 36);

    // digital gain alone (step zero keeps the word): a slow 6 dB fall of the input walks the
    // digital gain through a whole octave, every antilog entry, and the output holds the setpoint
    cfg_shadow[32*RBX_AGC_W_CTRL+RBX_AGC_CTRL_EN] = 1'b0;
    commit_now();
    cfg_shadow[32*RBX_AGC_W_CTRL+RBX_AGC_CTRL_EN] = 1'b1;
    cfg_shadow[32*RBX_AGC_W_CTRL+RBX_AGC_CTRL_FREEZE] = 1'b0;
    cfg_shadow[32*RBX_AGC_W_LOOP+:16] = 16'h0203;
    cfg_shadow[32*RBX_AGC_W_STEP+:16] = 16'd0;
    cfg_shadow[32*RBX_AGC_W_SETPOINT+:16] = 16'(2 * 12 * 1024);
    commit_now();
    tone_amp = 0.0;
    for (int k = 0; k <= 2000; k++) begin
      real amp;
      amp   = 4096.0 * $pow(2.0, -real'(k) / 2000.0);
      src_i = int'($floor(amp + 0.5));
      src_q = 0;
      repeat (64) @(posedge clk);
    end
    repeat (64 * 40) @(posedge clk);
    if (agc_gain != INIT_WORD) fail("word moved with a step of zero");
    if (fabs(read_power() - 24.0) > 0.02) fail("digital gain alone missed the setpoint");
    if ($signed(stat_data[32*RBX_AGC_S_DIGITAL_GAIN+:32]) < 32'sd60000)
      fail("digital gain did not reach about one octave");
    $display("digital gain alone: %0.4f log2 at the end, power %0.4f", real'($signed
             (stat_data[32*RBX_AGC_S_DIGITAL_GAIN+:32])) / 65536.0, read_power());
    $display("test length %0d clocks", cycle);
    $display("TEST PASSED: agc_detector");
    $finish;
  end

endmodule
