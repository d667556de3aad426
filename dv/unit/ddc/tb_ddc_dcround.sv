// Convergent rounding of the DC estimate in rbx_ddc, seen at the output
// About 64,000 clocks.
module tb_ddc_dcround;

  `include "rbx_defs.vh"
  `include "rbx_ddc_regs.vh"

  localparam real PI = 3.141592653589793;
  localparam integer WATCHDOG = 100000;
  localparam integer DC_SHIFT = 10;
  localparam integer OFFSET = 100;
  localparam integer SETTLE_CLOCKS = 30000;
  // two periods of the I modulation and four of the Q modulation
  localparam integer MEAN_SAMPLES = 2048;
  localparam real MEAN_TOL = 0.15;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg [32*RBX_DDC_NCFG-1:0] cfg_shadow = '0;
  reg [32*RBX_DDC_NCFG-1:0] cfg_committed = '0;
  reg cfg_reload = 1'b0;
  reg cfg_pending = 1'b0;
  wire cfg_ack;
  wire [32*RBX_DDC_NSTAT-1:0] stat_data;
  reg [13:0] adc_data = '0;
  wire ddc_valid;
  wire signed [15:0] ddc_i;
  wire signed [15:0] ddc_q;
  wire ddc_fullscale;
  wire acq_valid;
  wire signed [15:0] acq_i;
  wire signed [15:0] acq_q;
  wire evt_sat;

  wire [2:0] strobe_phase;

  rbx_strobe u_strobe (
      .clk         (clk),
      .rst_n       (rst_n),
      .strobe_phase(strobe_phase)
  );

  rbx_ddc #(
      .NCFG (RBX_DDC_NCFG),
      .NSTAT(RBX_DDC_NSTAT)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_shadow(cfg_shadow),
      .cfg_committed(cfg_committed),
      .cfg_reload(cfg_reload),
      .cfg_pending(cfg_pending),
      .cfg_ack(cfg_ack),
      .stat_data(stat_data),
      .strobe_phase(strobe_phase),
      .adc_data(adc_data),
      .agc_valid(1'b0),
      .agc_i(16'd0),
      .agc_q(16'd0),
      .ddc_valid(ddc_valid),
      .ddc_i(ddc_i),
      .ddc_q(ddc_q),
      .ddc_fullscale(ddc_fullscale),
      .acq_valid(acq_valid),
      .acq_i(acq_i),
      .acq_q(acq_q),
      .evt_sat(evt_sat)
  );

  always #8 clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED: ddc_dcround: watchdog after %0d clocks", WATCHDOG);
      $fatal(1, "watchdog");
    end
  end

  task automatic fail(input string reason);
    $display("TEST FAILED: ddc_dcround: %s", reason);
    $fatal(1, "%s", reason);
  endtask

  function automatic real fabs(input real x);
    return (x < 0.0) ? -x : x;
  endfunction

  // estimate to whole LSB, round half to even
  function automatic longint round_estimate(input longint estimate);
    longint whole, rest;
    whole = estimate >>> RBX_DDC_DC_FRAC;
    rest  = estimate - (whole <<< RBX_DDC_DC_FRAC);
    if (rest > (longint'(1) <<< (RBX_DDC_DC_FRAC - 1)) ||
        (rest == (longint'(1) <<< (RBX_DDC_DC_FRAC - 1)) && whole[0]))
      whole++;
    return whole;
  endfunction

  // IF stimulus: the codes OFFSET + (a + 1, b + 1, -a, -b) repeat every four clocks. The mean is
  // OFFSET + 0.5, so the estimate settles half way between two codes, the lower one even, and its
  // fs/4 ripple (about 0.3 LSB at DC_SHIFT 10) takes the rounded estimate to OFFSET on two samples
  // and OFFSET + 1 on the other two. A rounding that always picks OFFSET removes only DC, which the
  // filters reject, while the correct one leaves a term at fs/4 that lands on 0 Hz. a and b move
  // slowly so the filter roundings see many values and average out.
  int a_amp = 0;
  int b_amp = 0;

  // spec model of the estimate and the fs/4 part of its rounded value
  longint model_estimate = 0;
  bit model_on = 0;
  real model_re = 0.0;
  real model_im = 0.0;
  longint model_count = 0;

  always @(posedge clk) begin
    int code;
    longint whole;
    if (cycle % 4 == 0) begin
      a_amp = int'($floor(350.0 + 100.0 * $sin(2.0 * PI * real'(cycle) / 8192.0) + 0.5));
      b_amp = int'($floor(120.0 * $cos(2.0 * PI * real'(cycle) / 4096.0) + 0.5));
    end
    case (cycle % 4)
      0: code = OFFSET + a_amp + 1;
      1: code = OFFSET + b_amp + 1;
      2: code = OFFSET - a_amp;
      default: code = OFFSET - b_amp;
    endcase
    adc_data <= code[13:0];

    whole = round_estimate(model_estimate);
    if (model_on) begin
      // whole x (-j)^n
      case (cycle % 4)
        0: model_re += real'(whole);
        1: model_im -= real'(whole);
        2: model_re -= real'(whole);
        default: model_im += real'(whole);
      endcase
      model_count++;
    end
    model_estimate = model_estimate +
        (((longint'(code) <<< RBX_DDC_DC_FRAC) - model_estimate) >>> DC_SHIFT);
  end

  task automatic measure_mean(output real mean_i, output real mean_q);
    int n;
    mean_i = 0.0;
    mean_q = 0.0;
    n = 0;
    while (n < MEAN_SAMPLES) begin
      @(posedge clk);
      if (ddc_valid) begin
        mean_i += real'(ddc_i) / real'(MEAN_SAMPLES);
        mean_q += real'(ddc_q) / real'(MEAN_SAMPLES);
        n++;
      end
    end
  endtask

  initial begin
    real on_i, on_q, off_i, off_q, moved, expected, estimate;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    cfg_committed[32*RBX_DDC_W_CTRL+RBX_DDC_CTRL_EN] = 1'b1;
    cfg_committed[32*RBX_DDC_W_CTRL+RBX_DDC_CTRL_DC_EN] = 1'b1;
    cfg_committed[32*RBX_DDC_W_DC+:RBX_DDC_DC_SHIFT_W] = DC_SHIFT;
    cfg_shadow = cfg_committed;
    @(posedge clk);
    cfg_reload <= 1'b1;
    @(posedge clk);
    cfg_reload <= 1'b0;

    // settle, then the output mean with DC removal
    repeat (SETTLE_CLOCKS) @(posedge clk);
    estimate = real'($signed(stat_data[32*RBX_DDC_S_DC+:32])) / 65536.0;
    if (fabs(estimate - (real'(OFFSET) + 0.5)) > 0.5) fail("DC estimate not between the two codes");
    model_on = 1;
    measure_mean(on_i, on_q);
    model_on = 0;

    // the same stimulus without DC removal
    cfg_shadow[32*RBX_DDC_W_CTRL+RBX_DDC_CTRL_DC_EN] = 1'b0;
    cfg_pending <= 1'b1;
    @(posedge clk);
    while (!cfg_ack) @(posedge clk);
    cfg_pending <= 1'b0;
    cfg_committed = cfg_shadow;
    repeat (1000) @(posedge clk);
    measure_mean(off_i, off_q);

    // the mixer and the chain gain of 4 from the mixer to the output turn the fs/4 part of the
    // rounded estimate into a constant; its phase depends on the mixer phase, so compare magnitudes
    expected = 4.0 * $sqrt(model_re * model_re + model_im * model_im) / real'(model_count);
    moved = $sqrt((on_i - off_i) * (on_i - off_i) + (on_q - off_q) * (on_q - off_q));
    $display("estimate %0.4f LSB, output mean %0.3f %0.3f with DC removal, %0.3f %0.3f without",
             estimate, on_i, on_q, off_i, off_q);
    $display("DC removal moved the output mean by %0.3f LSB, model %0.3f LSB", moved, expected);
    if (expected < 1.0) fail("stimulus does not exercise the rounding");
    if (fabs(moved - expected) > MEAN_TOL) fail("rounded DC estimate off the model");
    if (stat_data[32*RBX_DDC_S_SAT_MAIN+:32] != 0) fail("unexpected saturation");

    $display("test length %0d clocks", cycle);
    $display("TEST PASSED: ddc_dcround");
    $finish;
  end

endmodule
