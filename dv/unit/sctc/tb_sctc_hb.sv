// rbx_sctc_hbcascade against an integer model for k from 0 to 6, tone response, k changes and reset
// About 1.3 million clocks.
module tb_sctc_hb;

  `include "rbx_sctc_defs.vh"

  localparam integer W = RBX_SCTC_FILT_W;
  localparam integer WATCHDOG = 3000000;
  localparam integer RANDOM_OUTPUTS = 200;
  localparam integer TONE_OUTPUTS = 256;
  localparam integer SETTLE = 16;
  localparam real PI = 3.141592653589793;
  localparam real TONE_AMPLITUDE = 60000.0;
  // the signal edge 0.75 Rs at r = 4.0016, as a fraction of the output rate
  localparam real EDGE = 0.1874;
  localparam real MODEL_TOL_DB = 0.01;
  // 90.0 dB less the measurement error of the rounded output at that level
  localparam real REJECTION_DB = 88.0;
  localparam integer COEF[0:3] = '{-297, 2133, -8742, 39674};

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #5 clk = ~clk;

  integer cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) begin
      $display("TEST FAILED: sctc_hb: watchdog after %0d clocks", WATCHDOG);
      $fatal(1, "watchdog");
    end
  end

  reg [2:0] hb_k = '0;
  reg in_valid = 1'b0;
  reg signed [W-1:0] in_i = '0;
  reg signed [W-1:0] in_q = '0;
  wire out_valid;
  wire signed [W-1:0] out_i;
  wire signed [W-1:0] out_q;
  wire out_sat;

  rbx_sctc_hbcascade dut (
      .clk(clk),
      .rst_n(rst_n),
      .hb_k(hb_k),
      .in_valid(in_valid),
      .in_i(in_i),
      .in_q(in_q),
      .out_valid(out_valid),
      .out_i(out_i),
      .out_q(out_q),
      .out_sat(out_sat)
  );

  // model: the samples each stage has had since it was emptied
  int hist_i[RBX_SCTC_K_MAX][$];
  int hist_q[RBX_SCTC_K_MAX][$];
  int want_i[$];
  int want_q[$];
  int got_i[$];
  int got_q[$];
  int model_k = 0;
  int want_sats = 0;
  int sats = 0;
  int errors = 0;
  int outputs = 0;
  int total_sats = 0;

  function automatic int round_even(longint sum, int drop);
    longint q;
    longint r;
    q = sum >>> drop;
    r = sum - (q <<< drop);
    if (r > (64'sd1 <<< (drop - 1)) || (r == (64'sd1 <<< (drop - 1)) && q[0])) q = q + 1;
    return int'(q);
  endfunction

  function automatic int limit(int value, inout int count);
    int top;
    top = (1 <<< (W - 1)) - 1;
    if (value > top) begin
      count++;
      return top;
    end
    if (value < -top - 1) begin
      count++;
      return -top - 1;
    end
    return value;
  endfunction

  // x[n - back] of a stage history, zero before the first sample
  function automatic longint past(ref int hist[$], input int back);
    int n;
    n = hist.size() - 1 - back;
    return n >= 0 ? hist[n] : 0;
  endfunction

  function automatic longint halfband(ref int hist[$]);
    longint sum;
    sum = past(hist, 7) <<< (RBX_SCTC_HB_COEF_FRAC - 1);
    for (int t = 0; t < 4; t++) sum += COEF[t] * (past(hist, 2 * t) + past(hist, 14 - 2 * t));
    return sum;
  endfunction

  // one sample into stage s; an even sample makes an output of the stage
  function automatic void feed(int s, int x_i, int x_q);
    int y_i;
    int y_q;
    int flags;
    if (s == model_k) begin
      want_i.push_back(x_i);
      want_q.push_back(x_q);
      return;
    end
    hist_i[s].push_back(x_i);
    hist_q[s].push_back(x_q);
    if (hist_i[s].size() % 2 == 1) begin
      flags = 0;
      y_i   = limit(round_even(halfband(hist_i[s]), RBX_SCTC_HB_COEF_FRAC), flags);
      y_q   = limit(round_even(halfband(hist_q[s]), RBX_SCTC_HB_COEF_FRAC), flags);
      if (flags != 0) want_sats++;
      feed(s + 1, y_i, y_q);
    end
  endfunction

  function automatic void empty_model(int k);
    for (int s = 0; s < RBX_SCTC_K_MAX; s++) begin
      hist_i[s].delete();
      hist_q[s].delete();
    end
    want_i.delete();
    want_q.delete();
    model_k = k;
  endfunction

  always @(posedge clk) begin
    if (rst_n && out_sat) sats++;
    if (rst_n && out_valid) begin
      outputs++;
      if (want_i.size() == 0) begin
        $display("TEST FAILED: sctc_hb: output with none expected at k = %0d", model_k);
        $fatal(1, "hb");
      end else begin
        if (out_i !== want_i[0] || out_q !== want_q[0]) begin
          errors++;
          if (errors < 10)
            $display(
                "mismatch at k = %0d: got %0d %0d, want %0d %0d",
                model_k,
                out_i,
                out_q,
                want_i[0],
                want_q[0]
            );
        end
        got_i.push_back(out_i);
        got_q.push_back(out_q);
        void'(want_i.pop_front());
        void'(want_q.pop_front());
      end
    end
  end

  task automatic drive(input int value_i, input int value_q, input int gap);
    feed(0, value_i, value_q);
    in_i <= W'(value_i);
    in_q <= W'(value_q);
    in_valid <= 1'b1;
    @(posedge clk);
    in_valid <= 1'b0;
    repeat (gap - 1) @(posedge clk);
  endtask

  task automatic drain();
    repeat (200) @(posedge clk);
    if (want_i.size() != 0) begin
      $display("TEST FAILED: sctc_hb: %0d outputs missing at k = %0d", want_i.size(), model_k);
      $fatal(1, "hb");
    end
    if (sats != want_sats) begin
      $display("TEST FAILED: sctc_hb: %0d saturation events, want %0d", sats, want_sats);
      $fatal(1, "hb");
    end
    total_sats += sats;
    sats = 0;
    want_sats = 0;
    got_i.delete();
    got_q.delete();
  endtask

  // A new k empties the cascade, and an output of the old k can still leave in the next clock.
  // The same k is set again by way of another value.
  task automatic set_k(input int k);
    if (hb_k == 3'(k)) begin
      hb_k <= 3'(k) ^ 3'd1;
      @(posedge clk);
    end
    hb_k <= 3'(k);
    @(posedge clk);
    @(posedge clk);
    empty_model(k);
    sats = 0;
    want_sats = 0;
  endtask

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

  // response of one halfband at f cycles an input sample
  function automatic real hb_gain(real freq);
    real re;
    real im;
    re = 0.5 * $cos(2.0 * PI * freq * 7);
    im = -0.5 * $sin(2.0 * PI * freq * 7);
    for (int t = 0; t < 4; t++) begin
      re += COEF[t] / 131072.0 * ($cos(
          2.0 * PI * freq * 2 * t
      ) + $cos(
          2.0 * PI * freq * (14 - 2 * t)
      ));
      im -= COEF[t] / 131072.0 * ($sin(
          2.0 * PI * freq * 2 * t
      ) + $sin(
          2.0 * PI * freq * (14 - 2 * t)
      ));
    end
    return $sqrt(re * re + im * im);
  endfunction

  // a tone at f cycles an output sample, measured at the frequency where it leaves
  task automatic tone(input int k, input real freq, input bit stop);
    real step;
    real out_freq;
    real gain_db;
    real model;
    int  inputs;
    step = 2.0 * PI * freq / (2.0 ** k);
    out_freq = freq - $floor(freq + 0.5);
    inputs = (TONE_OUTPUTS + SETTLE) << k;
    for (int n = 0; n < inputs; n++)
      drive(int'($floor(TONE_AMPLITUDE * $cos(step * n) + 0.5)), int'($floor(
            TONE_AMPLITUDE * $sin(step * n) + 0.5)), 8);
    repeat (200) @(posedge clk);
    gain_db = 20.0 * $log10(tone_gain(out_freq));
    model   = 1.0;
    for (int j = 0; j < k; j++) model *= hb_gain(freq / (2.0 ** (k - j)));
    $display("k = %0d, tone at %.4f of the output rate: %.4f dB, model %.4f dB", k, freq, gain_db,
             20.0 * $log10(model));
    if (stop) begin
      if (gain_db > -REJECTION_DB) begin
        $display("TEST FAILED: sctc_hb: alias rejection short");
        $fatal(1, "hb");
      end
    end else if (gain_db - 20.0 * $log10(
            model
        ) > MODEL_TOL_DB || 20.0 * $log10(
            model
        ) - gain_db > MODEL_TOL_DB) begin
      $display("TEST FAILED: sctc_hb: passband gain off the model");
      $fatal(1, "hb");
    end
    drain();
    set_k(k);
  endtask

  int top;

  initial begin
    top = (1 <<< (W - 1)) - 1;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (20) @(posedge clk);
    if (outputs != 0) begin
      $display("TEST FAILED: sctc_hb: output without input after reset");
      $fatal(1, "hb");
    end

    for (int k = 0; k <= RBX_SCTC_K_MAX; k++) begin
      set_k(k);
      // random samples, a tenth of them at full scale, strobes eight to eleven clocks apart
      for (int n = 0; n < (RANDOM_OUTPUTS << k); n++) begin
        if (n % 10 == 0)
          drive($urandom_range(2 * top + 1) - top - 1, $urandom_range(2 * top + 1) - top - 1, 8);
        else if ((n / 64) % 4 == 1)
          drive($urandom_range(1) ? top : -top - 1, $urandom_range(1) ? top : -top - 1, 8);
        else
          drive($urandom_range(40001) - 20000, $urandom_range(40001) - 20000, $urandom_range(8, 11
                ));
      end
      drain();
      set_k(k);

      // tones: the signal edge, inside it, and the worst aliases of the last and first stage
      if (k == 0) begin
        tone(k, 0.13, 1'b0);
      end else begin
        tone(k, EDGE, 1'b0);
        tone(k, -0.1, 1'b0);
        tone(k, 1.0 - EDGE, 1'b1);
        if (k > 1) tone(k, (2.0 ** (k - 1)) - EDGE, 1'b1);
      end
    end

    // a change of k with work in flight, then the first outputs of the new k
    set_k(6);
    for (int n = 0; n < 300; n++) drive($urandom_range(40001) - 20000, 3000, 8);
    drive(1000, 1000, 3);
    set_k(2);
    repeat (3) @(posedge clk);
    for (int n = 0; n < 200; n++) drive($urandom_range(40001) - 20000, -3000, 8);
    drain();

    // reset in mid-stream at k = 3; the first clock after reset takes up the new k
    set_k(3);
    for (int n = 0; n < 100; n++) drive($urandom_range(40001) - 20000, 5000, 8);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    empty_model(3);
    sats = 0;
    want_sats = 0;
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    for (int n = 0; n < 200; n++) drive($urandom_range(40001) - 20000, -5000, 8);
    drain();

    if (errors != 0) begin
      $display("TEST FAILED: sctc_hb: %0d outputs off the model", errors);
      $fatal(1, "hb");
    end
    if (total_sats == 0) begin
      $display("TEST FAILED: sctc_hb: no saturation seen");
      $fatal(1, "hb");
    end
    $display("%0d outputs checked, %0d saturation events, %0d clocks", outputs, total_sats, cycles);
    $display("TEST PASSED: sctc_hb");
    $finish;
  end

endmodule
