// rbx_sctc_lpf against an integer model of the FIR, its impulse and tone response, and reset
// About 60,000 clocks.
module tb_sctc_lpf;

  `include "rbx_sctc_defs.vh"

  localparam integer W = RBX_SCTC_FILT_W;
  localparam integer WATCHDOG = 200000;
  localparam integer RANDOM_SAMPLES = 3000;
  localparam integer TONE_SAMPLES = 1024;
  localparam integer SETTLE = 24;
  localparam real PI = 3.141592653589793;
  localparam real TONE_AMPLITUDE = 60000.0;
  // ripple 0.032 dB peak to peak, rejection 48.16 dB at 0.5 and more from 0.40
  localparam real RIPPLE_DB = 0.032;
  localparam real REJECTION_DB = 48.1;
  localparam real MODEL_TOL_DB = 0.005;
  localparam integer TAPS[0:18] = '{
      -2,
      3,
      4,
      -17,
      3,
      47,
      -54,
      -80,
      304,
      608,
      304,
      -80,
      -54,
      47,
      3,
      -17,
      4,
      3,
      -2
  };

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #5 clk = ~clk;

  integer cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) begin
      $display("TEST FAILED: sctc_lpf: watchdog after %0d clocks", WATCHDOG);
      $fatal(1, "watchdog");
    end
  end

  reg in_valid = 1'b0;
  reg signed [W-1:0] in_i = '0;
  reg signed [W-1:0] in_q = '0;
  wire out_valid;
  wire signed [W-1:0] out_i;
  wire signed [W-1:0] out_q;
  wire out_sat;

  rbx_sctc_lpf dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_i(in_i),
      .in_q(in_q),
      .out_valid(out_valid),
      .out_i(out_i),
      .out_q(out_q),
      .out_sat(out_sat)
  );

  // model: history since reset, expected outputs in order
  int hist_i[$];
  int hist_q[$];
  int want_i[$];
  int want_q[$];
  bit want_sat[$];
  int got_i[$];
  int got_q[$];
  int errors = 0;
  int outputs = 0;
  int saturated = 0;

  function automatic int round_even(longint sum, int drop);
    longint q;
    longint r;
    q = sum >>> drop;
    r = sum - (q <<< drop);
    if (r > (64'sd1 <<< (drop - 1)) || (r == (64'sd1 <<< (drop - 1)) && q[0])) q = q + 1;
    return int'(q);
  endfunction

  function automatic int limit(int value, output bit sat);
    int top;
    top = (1 <<< (W - 1)) - 1;
    sat = 1'b0;
    if (value > top) begin
      sat = 1'b1;
      return top;
    end
    if (value < -top - 1) begin
      sat = 1'b1;
      return -top - 1;
    end
    return value;
  endfunction

  function automatic int filter(ref int hist[$]);
    longint sum;
    int n;
    sum = 0;
    n   = hist.size();
    for (int t = 0; t < 19; t++) if (n - 1 - t >= 0) sum += longint'(TAPS[t]) * hist[n-1-t];
    return round_even(sum, RBX_SCTC_LPF_FRAC);
  endfunction

  task automatic drive(input int value_i, input int value_q, input int gap);
    bit sat_i;
    bit sat_q;
    int y_i;
    int y_q;
    hist_i.push_back(value_i);
    hist_q.push_back(value_q);
    y_i = limit(filter(hist_i), sat_i);
    y_q = limit(filter(hist_q), sat_q);
    want_i.push_back(y_i);
    want_q.push_back(y_q);
    want_sat.push_back(sat_i | sat_q);
    in_i <= W'(value_i);
    in_q <= W'(value_q);
    in_valid <= 1'b1;
    @(posedge clk);
    in_valid <= 1'b0;
    repeat (gap - 1) @(posedge clk);
  endtask

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      outputs++;
      if (out_sat) saturated++;
      if (want_i.size() == 0) begin
        $display("TEST FAILED: sctc_lpf: output with none expected");
        $fatal(1, "lpf");
      end else begin
        if (out_i !== want_i[0] || out_q !== want_q[0] || out_sat !== want_sat[0]) begin
          errors++;
          if (errors < 10)
            $display(
                "mismatch: got %0d %0d sat %0d, want %0d %0d sat %0d",
                out_i,
                out_q,
                out_sat,
                want_i[0],
                want_q[0],
                want_sat[0]
            );
        end
        got_i.push_back(out_i);
        got_q.push_back(out_q);
        void'(want_i.pop_front());
        void'(want_q.pop_front());
        void'(want_sat.pop_front());
      end
    end
  end

  task automatic restart();
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    hist_i.delete();
    hist_q.delete();
    want_i.delete();
    want_q.delete();
    want_sat.delete();
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
  endtask

  task automatic drain();
    repeat (12) @(posedge clk);
    if (want_i.size() != 0) begin
      $display("TEST FAILED: sctc_lpf: %0d outputs missing", want_i.size());
      $fatal(1, "lpf");
    end
    got_i.delete();
    got_q.delete();
  endtask

  // gain of the outputs at a frequency in cycles a sample, after the filter has filled
  function automatic real tone_gain(real freq);
    real re;
    real im;
    re = 0.0;
    im = 0.0;
    for (int n = SETTLE; n < got_i.size(); n++) begin
      re += got_i[n] * $cos(2.0 * PI * freq * n) + got_q[n] * $sin(2.0 * PI * freq * n);
      im += got_q[n] * $cos(2.0 * PI * freq * n) - got_i[n] * $sin(2.0 * PI * freq * n);
    end
    return $sqrt(re * re + im * im) / (got_i.size() - SETTLE) / TONE_AMPLITUDE;
  endfunction

  function automatic real model_gain(real freq);
    real re;
    real im;
    re = 0.0;
    im = 0.0;
    for (int t = 0; t < 19; t++) begin
      re += TAPS[t] * $cos(2.0 * PI * freq * t);
      im -= TAPS[t] * $sin(2.0 * PI * freq * t);
    end
    return $sqrt(re * re + im * im) / 1024.0;
  endfunction

  real pass_freqs[5] = '{0.0, 0.05, 0.1, 0.15, 0.19};
  real stop_freqs[4] = '{0.40, 0.43, 0.47, 0.5};
  real gain_db;
  real model_db;
  real pass_max;
  real pass_min;
  int  top;

  initial begin
    top = (1 <<< (W - 1)) - 1;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (20) @(posedge clk);
    if (outputs != 0) begin
      $display("TEST FAILED: sctc_lpf: output without input after reset");
      $fatal(1, "lpf");
    end

    // impulse response, read against the numerics table
    drive(4096, -4096, 8);
    for (int n = 0; n < 24; n++) drive(0, 0, 8);
    repeat (12) @(posedge clk);
    for (int t = 0; t < 19; t++) begin
      if (got_i[t] != 4 * TAPS[t] || got_q[t] != -4 * TAPS[t]) begin
        $display("TEST FAILED: sctc_lpf: impulse tap %0d is %0d %0d, want %0d", t, got_i[t],
                 got_q[t], 4 * TAPS[t]);
        $fatal(1, "lpf");
      end
    end
    drain();

    // Random samples at random spacing, with runs near full scale. Strobes on consecutive clocks
    // lost samples in Verilator 5.052 with this bench, so they come at least two clocks apart.
    for (int n = 0; n < RANDOM_SAMPLES; n++) begin
      if (n % 500 < 100)
        drive($urandom_range(2 * top + 1) - top - 1, $urandom_range(2 * top + 1) - top - 1,
              $urandom_range(2, 9));
      else drive($urandom_range(2001) - 1000, $urandom_range(20001) - 10000, $urandom_range(2, 9));
    end
    // a pattern that follows the signs of the taps saturates both ends
    for (int n = 0; n < 40; n++) begin
      int s;
      s = TAPS[18-(n%19)] < 0 ? -top - 1 : top;
      drive(s, -s - 1, 2);
    end
    drain();

    // tones
    pass_max = -100.0;
    pass_min = 100.0;
    foreach (pass_freqs[f]) begin
      restart();
      for (int n = 0; n < TONE_SAMPLES + SETTLE; n++)
      drive(int'($floor(TONE_AMPLITUDE * $cos(2.0 * PI * pass_freqs[f] * n) + 0.5)), int'($floor(
            TONE_AMPLITUDE * $sin(2.0 * PI * pass_freqs[f] * n) + 0.5)), 8);
      repeat (12) @(posedge clk);
      gain_db  = 20.0 * $log10(tone_gain(pass_freqs[f]));
      model_db = 20.0 * $log10(model_gain(pass_freqs[f]));
      $display("passband %.3f: %.4f dB, model %.4f dB", pass_freqs[f], gain_db, model_db);
      if (gain_db > pass_max) pass_max = gain_db;
      if (gain_db < pass_min) pass_min = gain_db;
      if (gain_db - model_db > MODEL_TOL_DB || model_db - gain_db > MODEL_TOL_DB) begin
        $display("TEST FAILED: sctc_lpf: passband gain off the model");
        $fatal(1, "lpf");
      end
      drain();
    end
    if (pass_max - pass_min > RIPPLE_DB) begin
      $display("TEST FAILED: sctc_lpf: passband ripple %.4f dB", pass_max - pass_min);
      $fatal(1, "lpf");
    end
    foreach (stop_freqs[f]) begin
      restart();
      for (int n = 0; n < TONE_SAMPLES + SETTLE; n++)
      drive(int'($floor(TONE_AMPLITUDE * $cos(2.0 * PI * stop_freqs[f] * n) + 0.5)), int'($floor(
            TONE_AMPLITUDE * $sin(2.0 * PI * stop_freqs[f] * n) + 0.5)), 8);
      repeat (12) @(posedge clk);
      gain_db = 20.0 * $log10(tone_gain(stop_freqs[f]));
      $display("stopband %.3f: %.2f dB, model %.2f dB", stop_freqs[f], gain_db, 20.0 * $log10
               (model_gain(stop_freqs[f])));
      if (gain_db > -REJECTION_DB) begin
        $display("TEST FAILED: sctc_lpf: stopband rejection short at %.3f", stop_freqs[f]);
        $fatal(1, "lpf");
      end
      drain();
    end

    // reset in mid-stream, then the first samples after it
    for (int n = 0; n < 30; n++) drive($urandom_range(20001) - 10000, 5000, 3);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    hist_i.delete();
    hist_q.delete();
    want_i.delete();
    want_q.delete();
    want_sat.delete();
    rst_n <= 1'b1;
    @(posedge clk);
    for (int n = 0; n < 25; n++) drive($urandom_range(20001) - 10000, -7000, 2);
    drain();

    if (errors != 0) begin
      $display("TEST FAILED: sctc_lpf: %0d outputs off the model", errors);
      $fatal(1, "lpf");
    end
    if (saturated == 0) begin
      $display("TEST FAILED: sctc_lpf: no saturated output seen");
      $fatal(1, "lpf");
    end
    $display("%0d saturated outputs", saturated);
    $display("passband ripple %.4f dB over %0d outputs checked", pass_max - pass_min, outputs);
    $display("TEST PASSED: sctc_lpf");
    $finish;
  end

endmodule
