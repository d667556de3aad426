// Compensation delay through the real DDC: DELAY = D_VGA + 114.5 hides the analog steps
// About 212,000 clocks.
module tb_agc_ddc;

  `include "rbx_defs.vh"
  `include "rbx_ddc_regs.vh"
  `include "rbx_agc_regs.vh"

  localparam real PI = 3.141592653589793;
  localparam integer WATCHDOG = 600000;

  // ADC model as in the top-level testbench: the word on agc_gain in clock n sets the gain of the
  // sample on adc_data in clock n + VGA_DELAY, 0.5 dB per LSB, 0 dB at word 120
  localparam integer VGA_DELAY = 24;
  localparam integer INIT_WORD = 120;
  localparam real STEP_DB = 0.5;
  // DELAY = VGA_DELAY + 114.5, rounded up
  localparam integer GOOD_DELAY = VGA_DELAY + 115;
  // stated figures (doc/numerics/agc.rst): a compensated step leaves at most a fifth of the analog
  // step from one sample to the next, a compensation one sample off leaves most of it
  localparam real GOOD_STEP_DB = 0.12;
  localparam real BAD_STEP_DB = 0.3;
  localparam integer MIN_WORD_CHANGES = 10;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg [32*RBX_DDC_NCFG-1:0] ddc_cfg = '0;
  reg [32*RBX_AGC_NCFG-1:0] agc_shadow = '0;
  reg [32*RBX_AGC_NCFG-1:0] agc_committed = '0;
  reg agc_pending = 1'b0;
  reg cfg_reload = 1'b0;
  wire ddc_ack;
  wire agc_ack;
  wire [32*RBX_DDC_NSTAT-1:0] ddc_stat;
  wire [32*RBX_AGC_NSTAT-1:0] agc_stat;
  reg [13:0] adc_data = '0;
  wire ddc_valid;
  wire ddc_fullscale;
  wire acq_valid;
  wire agc_valid;
  wire ddc_sat;
  wire agc_fullscale;
  wire agc_sat;
  wire [15:0] ddc_i;
  wire [15:0] ddc_q;
  wire [15:0] acq_i;
  wire [15:0] acq_q;
  wire signed [15:0] agc_i;
  wire signed [15:0] agc_q;
  wire [7:0] agc_gain;

  wire [2:0] strobe_phase;

  rbx_strobe u_strobe (
      .clk         (clk),
      .rst_n       (rst_n),
      .strobe_phase(strobe_phase)
  );

  rbx_ddc u_ddc (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_shadow(ddc_cfg),
      .cfg_committed(ddc_cfg),
      .cfg_reload(cfg_reload),
      .cfg_pending(1'b0),
      .cfg_ack(ddc_ack),
      .stat_data(ddc_stat),
      .strobe_phase(strobe_phase),
      .adc_data(adc_data),
      .agc_valid(agc_valid),
      .agc_i(agc_i),
      .agc_q(agc_q),
      .ddc_valid(ddc_valid),
      .ddc_i(ddc_i),
      .ddc_q(ddc_q),
      .ddc_fullscale(ddc_fullscale),
      .acq_valid(acq_valid),
      .acq_i(acq_i),
      .acq_q(acq_q),
      .evt_sat(ddc_sat)
  );

  rbx_agc dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_shadow(agc_shadow),
      .cfg_committed(agc_committed),
      .cfg_reload(cfg_reload),
      .cfg_pending(agc_pending),
      .cfg_ack(agc_ack),
      .stat_data(agc_stat),
      .ddc_valid(ddc_valid),
      .ddc_i(ddc_i),
      .ddc_q(ddc_q),
      .ddc_fullscale(ddc_fullscale),
      .agc_valid(agc_valid),
      .agc_i(agc_i),
      .agc_q(agc_q),
      .agc_gain(agc_gain),
      .evt_fullscale(agc_fullscale),
      .evt_sat(agc_sat)
  );

  always #8 clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED: agc_ddc: watchdog after %0d clocks", WATCHDOG);
      $fatal(1, "watchdog");
    end
  end

  task automatic fail(input string reason);
    $display("TEST FAILED: agc_ddc: %s", reason);
    $fatal(1, "%s", reason);
  endtask

  // ADC model, driven on the falling edge
  int gain_history[1024];
  int write_index = 0;
  real input_amp = 500.0;

  always @(negedge clk) begin
    real gain;
    real value;
    real turns;
    int  code;
    gain_history[write_index] = agc_gain;
    gain = $pow(
        10.0, STEP_DB * real'(gain_history[(write_index-VGA_DELAY+1024)%1024] - INIT_WORD) / 20.0);
    write_index = (write_index + 1) % 1024;
    turns = (16.0e6 + 0.3e6) / 64.0e6 * real'(cycle);
    turns = turns - $floor(turns);
    value = input_amp * gain * $cos(2.0 * PI * turns);
    code = int'($floor(value + 0.5));
    if (code > 8191) code = 8191;
    if (code < -8192) code = -8192;
    adc_data <= code[13:0];
  end

  // largest change of the output amplitude from one sample to the next
  real last_db = 0.0;
  real worst_step = 0.0;
  bit  watch = 0;
  int  word_changes = 0;
  int  last_word = 0;

  always @(posedge clk) begin
    real mag;
    real level;
    if (agc_valid) begin
      mag   = $sqrt(real'(agc_i) * real'(agc_i) + real'(agc_q) * real'(agc_q));
      level = 20.0 * $log10(mag + 1.0e-9);
      if (watch && (level - last_db > worst_step)) worst_step = level - last_db;
      if (watch && (last_db - level > worst_step)) worst_step = last_db - level;
      last_db = level;
    end
    if (agc_gain != last_word) begin
      if (watch) word_changes++;
      last_word = agc_gain;
    end
  end

  task automatic ramp(input real from_amp, input real to_amp, input int samples);
    for (int k = 0; k <= samples; k++) begin
      input_amp = from_amp * $pow(to_amp / from_amp, real'(k) / real'(samples));
      repeat (8) @(posedge clk);
    end
  endtask

  task automatic run_ramps(input int delay, output real step_db);
    agc_shadow[32*RBX_AGC_W_DELAY+:RBX_AGC_DELAY_W] = delay[RBX_AGC_DELAY_W-1:0];
    agc_pending <= 1'b1;
    @(posedge clk);
    while (!agc_ack) @(posedge clk);
    agc_pending <= 1'b0;
    agc_committed = agc_shadow;
    worst_step = 0.0;
    word_changes = 0;
    watch = 1;
    ramp(500.0, 1000.0, 4000);
    ramp(1000.0, 500.0, 4000);
    watch   = 0;
    step_db = worst_step;
    $display("DELAY %0d: %0d word changes, largest output step %0.4f dB", delay, word_changes,
             worst_step);
    if (word_changes < MIN_WORD_CHANGES) fail("too few analog word changes");
  endtask

  // output samples at full scale, which a clip would leave
  integer at_limit = 0;
  always @(posedge clk) begin
    if (agc_valid && (agc_i == 16'sh7fff || agc_i == -16'sh8000 || agc_q == 16'sh7fff || agc_q == -16'sh8000))
      at_limit++;
  end

  initial begin
    real step_db;
    ddc_cfg[32*RBX_DDC_W_CTRL+RBX_DDC_CTRL_EN] = 1'b1;
    agc_committed[32*RBX_AGC_W_CTRL+RBX_AGC_CTRL_EN] = 1'b1;
    agc_committed[32*RBX_AGC_W_LOOP+:32] = 32'd5 | (32'd2 << RBX_AGC_LOOP_SHIFT_LSB);
    agc_committed[32*RBX_AGC_W_SETPOINT+:16] = 16'd24 * 16'd1024;
    agc_committed[32*RBX_AGC_W_STEP+:16] = 16'(int'(STEP_DB * 4096.0));
    agc_committed[32*RBX_AGC_W_INIT+:8] = INIT_WORD;
    agc_committed[32*RBX_AGC_W_DELAY+:12] = GOOD_DELAY;
    agc_shadow = agc_committed;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    cfg_reload <= 1'b1;
    @(posedge clk);
    cfg_reload <= 1'b0;
    repeat (64 * 300) @(posedge clk);

    run_ramps(GOOD_DELAY, step_db);
    if (step_db > GOOD_STEP_DB) fail("steps seen with the stated delay");
    run_ramps(GOOD_DELAY - 8, step_db);
    if (step_db < BAD_STEP_DB) fail("a compensation one sample early went unseen");
    run_ramps(GOOD_DELAY + 8, step_db);
    if (step_db < BAD_STEP_DB) fail("a compensation one sample late went unseen");

    if (ddc_sat || agc_sat) fail("unexpected saturation event");
    // FULLSCALE bits 31:16 count the clipped output samples
    $display("%0d output samples at full scale, %0d counted as clipped", at_limit,
             agc_stat[32*RBX_AGC_S_FULLSCALE+16+:16]);
    if (at_limit == 0 && agc_stat[32*RBX_AGC_S_FULLSCALE+16+:16] != 16'd0)
      fail($sformatf("%0d clipped samples counted, none at full scale",
                     agc_stat[32*RBX_AGC_S_FULLSCALE+16+:16]));
    $display("test length %0d clocks", cycle);
    $display("TEST PASSED: agc_ddc");
    $finish;
  end

endmodule
