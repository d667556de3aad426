// rbx_cpll_wipe: rotation against a real-valued model and every dump against the sum of its samples (91 k clocks)

module tb_cpll_wipe;

  localparam longint unsigned WATCHDOG = 120_000;
  localparam real TWO_PI = 6.283185307179586;
  localparam real TRIG_AMPLITUDE = 32767.0;
  // table error (0.62 LSB of 32767 on each product) plus the output rounding
  localparam real WIPE_TOLERANCE = 1.8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  string test_name = "cpll_wipe_dump";

  always #8 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED: %s: watchdog after %0d clocks", test_name, cycle);
      $fatal(1, "watchdog");
    end
  end

  task automatic fail(input string reason);
    $display("TEST FAILED: %s: %s", test_name, reason);
    $fatal(1, reason);
  endtask

  // stimulus
  logic wipe_enable = 1'b1;
  logic [3:0] wipe_dump_log2 = 4'd3;
  logic [39:0] cpll_phase = '0;
  logic [39:0] nco_step = 40'h0_1234_5678;
  logic agc_valid = 1'b0;
  logic signed [15:0] agc_i = '0;
  logic signed [15:0] agc_q = '0;
  logic [19:0] trig_alt_phase = '0;
  logic [2:0] strobe_count = 3'd0;
  int big_samples = 0;

  wire wo_valid;
  wire signed [15:0] wo_i;
  wire signed [15:0] wo_q;
  wire dump_boundary;
  wire dump_valid;
  wire signed [23:0] dump_i;
  wire signed [23:0] dump_q;
  wire [3:0] dump_log2;
  wire [15:0] trig_sin;
  wire [15:0] trig_cos;

  rbx_cpll_wipe dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .wipe_enable   (wipe_enable),
      .wipe_dump_log2(wipe_dump_log2),
      .cpll_phase    (cpll_phase),
      .agc_valid     (agc_valid),
      .agc_i         (agc_i),
      .agc_q         (agc_q),
      .wo_valid      (wo_valid),
      .wo_i          (wo_i),
      .wo_q          (wo_q),
      .dump_boundary (dump_boundary),
      .dump_valid    (dump_valid),
      .dump_i        (dump_i),
      .dump_q        (dump_q),
      .dump_log2     (dump_log2),
      .trig_alt_phase(trig_alt_phase),
      .trig_sin      (trig_sin),
      .trig_cos      (trig_cos)
  );

  // NCO, 8 Msps strobe and samples; every fourth sample is near full scale to reach the clamp
  always @(posedge clk) begin
    cpll_phase <= cpll_phase + nco_step;
    trig_alt_phase <= 20'($urandom);
    if (rst_n) strobe_count <= strobe_count + 3'd1;
    agc_valid <= rst_n && (strobe_count == 3'd7);
    if (rst_n && strobe_count == 3'd7) begin
      if (($urandom & 3) == 0) begin
        agc_i <= ($urandom & 1) ? 16'sd32767 : -16'sd32768;
        agc_q <= ($urandom & 1) ? 16'sd32767 : -16'sd32768;
        big_samples <= big_samples + 1;
      end else begin
        agc_i <= 16'($urandom_range(24000, 0) - 12000);
        agc_q <= 16'($urandom_range(24000, 0) - 12000);
      end
    end
  end

  // wipe-off model: rotation by minus the sampled phase, half an LSB late as the table is
  real expect_i_q[$];
  real expect_q_q[$];
  bit expect_on_q[$];
  int wipe_checked = 0;

  function automatic real clamp16(input real value);
    if (value > 32767.0) return 32767.0;
    if (value < -32768.0) return -32768.0;
    return value;
  endfunction

  always @(posedge clk) begin
    if (agc_valid) begin
      real theta;
      real cos_value;
      real sin_value;
      theta = TWO_PI * (real'(cpll_phase[39:20]) + 0.5) / 1048576.0;
      cos_value = TRIG_AMPLITUDE * $cos(theta);
      sin_value = TRIG_AMPLITUDE * $sin(theta);
      expect_i_q.push_back(clamp16((real'(agc_i) * cos_value + real'(agc_q) * sin_value) / 32768.0
                           ));
      expect_q_q.push_back(clamp16((real'(agc_q) * cos_value - real'(agc_i) * sin_value) / 32768.0
                           ));
      expect_on_q.push_back(wipe_enable);
    end
    if (rst_n && wo_valid) begin
      real want_i;
      real want_q;
      bit  on;
      if (expect_i_q.size() == 0) fail("wo_valid without an input sample");
      want_i = expect_i_q.pop_front();
      want_q = expect_q_q.pop_front();
      on = expect_on_q.pop_front();
      // samples that cross an enable change are not checked, the dump check still covers them
      if (on && wipe_enable) begin
        if ((real'(wo_i) - want_i > WIPE_TOLERANCE) || (want_i - real'(wo_i) > WIPE_TOLERANCE) ||
            (real'(wo_q) - want_q > WIPE_TOLERANCE) || (want_q - real'(wo_q) > WIPE_TOLERANCE)) begin
          fail($sformatf("wipe-off %0d %0d, model %0.2f %0.2f", wo_i, wo_q, want_i, want_q));
        end
        wipe_checked++;
      end else if (!on && !wipe_enable && (wo_i != 0 || wo_q != 0)) begin
        fail("wipe-off not zero while disabled");
      end
    end
  end

  // dump model: sum of 2^d wipe-off samples from the enable or the last dump, times 2^(8-d),
  // rounded half to even
  longint sum_i = 0;
  longint sum_q = 0;
  int sample_count = 0;
  longint dump_want_i[$];
  longint dump_want_q[$];
  int dump_want_d[$];
  int dumps_checked = 0;
  int first_dumps_checked = 0;
  bit first_dump = 1'b1;
  int dumps_per_d[16];

  function automatic int clamp_d(input logic [3:0] d);
    if (d < 4'd3) return 3;
    if (d > 4'd13) return 13;
    return int'(d);
  endfunction

  function automatic longint scale_even(input longint sum, input int d);
    longint wide;
    longint quotient;
    longint remainder;
    longint half;
    int shift;
    wide  = sum * 32;
    shift = d - 3;
    if (shift == 0) return wide;
    quotient = wide >>> shift;
    remainder = wide - (quotient <<< shift);
    half = longint'(1) <<< (shift - 1);
    if (remainder > half || (remainder == half && quotient[0])) quotient++;
    return quotient;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (dump_valid) begin
        if (dump_want_i.size() == 0) fail("dump_valid without a model dump");
        if (longint'(dump_i) != dump_want_i[0] || longint'(dump_q) != dump_want_q[0] ||
            int'(dump_log2) != dump_want_d[0]) begin
          fail($sformatf(
               "dump %0d %0d at d %0d, model %0d %0d at d %0d",
               dump_i,
               dump_q,
               dump_log2,
               dump_want_i[0],
               dump_want_q[0],
               dump_want_d[0]
               ));
        end
        void'(dump_want_i.pop_front());
        void'(dump_want_q.pop_front());
        void'(dump_want_d.pop_front());
        dumps_checked++;
      end
      if (!wipe_enable) begin
        sum_i = 0;
        sum_q = 0;
        sample_count = 0;
      end else if (wo_valid) begin
        sum_i += longint'(wo_i);
        sum_q += longint'(wo_q);
        sample_count++;
        if (sample_count >= (1 << clamp_d(wipe_dump_log2))) begin
          dump_want_i.push_back(scale_even(sum_i, clamp_d(wipe_dump_log2)));
          dump_want_q.push_back(scale_even(sum_q, clamp_d(wipe_dump_log2)));
          dump_want_d.push_back(clamp_d(wipe_dump_log2));
          dumps_per_d[clamp_d(wipe_dump_log2)]++;
          if (first_dump) first_dumps_checked++;
          first_dump = 1'b0;
          sum_i = 0;
          sum_q = 0;
          sample_count = 0;
        end
      end
    end
  end

  // dump boundary in the clock of the last sample, and no dump while disabled
  int boundary_count = 0;

  always @(posedge clk) begin
    if (rst_n && dump_boundary) begin
      boundary_count++;
      if (!wipe_enable || !wo_valid) fail("dump boundary without a sample or while disabled");
    end
  end

  // a new d is applied right after a dump, as the unit does on its boundary
  task automatic run_dumps(input logic [3:0] d, input int count);
    int seen;
    wipe_dump_log2 <= d;
    seen = 0;
    while (seen < count) begin
      @(posedge clk);
      if (dump_valid) seen++;
    end
  endtask

  initial begin
    // enabled through the reset and straight after it, so the first dump starts with the reset
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    while (first_dumps_checked == 0 || dumps_checked == 0) @(posedge clk);

    run_dumps(4'd3, 40);
    run_dumps(4'd5, 12);
    run_dumps(4'd8, 4);
    run_dumps(4'd2, 8);
    run_dumps(4'd10, 1);
    run_dumps(4'd14, 1);

    // disable between dumps, then a fresh start
    @(posedge clk);
    wipe_dump_log2 <= 4'd4;
    repeat (300) @(posedge clk);
    wipe_enable <= 1'b0;
    repeat (101) @(posedge clk);
    wipe_enable <= 1'b1;
    run_dumps(4'd4, 10);

    // core reset in the middle of a dump, with the unit left enabled
    repeat (77) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    if (wo_valid || dump_valid || dump_boundary || wo_i != 0 || dump_i != 0 || dump_q != 0 ||
        dump_log2 != 4'd3) begin
      fail("outputs not at their reset values");
    end
    repeat (3) @(posedge clk);
    expect_i_q.delete();
    expect_q_q.delete();
    expect_on_q.delete();
    dump_want_i.delete();
    dump_want_q.delete();
    dump_want_d.delete();
    sum_i = 0;
    sum_q = 0;
    sample_count = 0;
    rst_n <= 1'b1;
    run_dumps(4'd4, 10);

    repeat (40) @(posedge clk);
    if (dump_want_i.size() != 0) fail("model dump not produced");
    if (wipe_checked < 2000 || big_samples < 400 || dumps_per_d[13] != 1 || dumps_per_d[3] < 40) begin
      fail($sformatf(
           "coverage: %0d samples, %0d near full scale, %0d dumps",
           wipe_checked,
           big_samples,
           dumps_checked
           ));
    end
    if (boundary_count != dumps_checked) fail("dump boundaries and dumps differ");
    if (first_dumps_checked != 1) fail("first dump after the reset not checked");
    $display("%s: %0d wipe-off samples, %0d dumps, %0d clocks", test_name, wipe_checked,
             dumps_checked, cycle);
    $display("TEST PASSED: %s", test_name);
    $finish;
  end

endmodule
