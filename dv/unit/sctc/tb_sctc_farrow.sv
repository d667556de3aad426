// rbx_sctc_farrow against an integer model of the symbol NCO and the parabolic interpolator
// About 225,000 clocks.
module tb_sctc_farrow;

  `include "rbx_sctc_defs.vh"

  localparam integer W = RBX_SCTC_FILT_W;
  localparam integer WATCHDOG = 1000000;
  localparam integer SEGMENT = 600;
  localparam integer SETTLE = 80;
  localparam real PI = 3.141592653589793;
  localparam real TONE_AMPLITUDE = 60000.0;
  // largest error of the parabolic interpolant over mu for a tone at 0.1 and 0.05 of the input
  // rate, -27.6 dB and -38.5 dB of the amplitude, with 0.1 dB for the rounding of the output
  localparam real TONE_FREQ[2] = '{0.1, 0.05};
  localparam real TONE_LIMIT_DB[2] = '{-27.5, -38.4};
  localparam longint unsigned ONE = 64'd1 << 32;
  localparam longint unsigned STEP_TOP = (64'd1 << 34) - 1;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #5 clk = ~clk;

  integer cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) begin
      $display("TEST FAILED: sctc_farrow: watchdog after %0d clocks", WATCHDOG);
      $fatal(1, "watchdog");
    end
  end

  reg [31:0] sym_freq = 32'd67108864;
  reg [2:0] far_k = 3'd0;
  reg signed [23:0] corr = '0;
  reg in_valid = 1'b0;
  reg signed [W-1:0] in_i = '0;
  reg signed [W-1:0] in_q = '0;
  wire out_valid;
  wire signed [W-1:0] out_i;
  wire signed [W-1:0] out_q;
  wire out_sym;
  wire [15:0] out_mu;
  wire out_sat;
  wire step_sat;

  rbx_sctc_farrow dut (
      .clk(clk),
      .rst_n(rst_n),
      .sym_freq(sym_freq),
      .k(far_k),
      .corr(corr),
      .in_valid(in_valid),
      .in_i(in_i),
      .in_q(in_q),
      .out_valid(out_valid),
      .out_i(out_i),
      .out_q(out_q),
      .out_sym(out_sym),
      .out_mu(out_mu),
      .out_sat(out_sat),
      .step_sat(step_sat)
  );

  // model state
  longint unsigned model_acc;
  longint unsigned model_step;
  int model_phase;
  int model_count;
  int line_i[4];
  int line_q[4];

  // expected outputs in order
  int want_i[$];
  int want_q[$];
  bit want_sym[$];
  int want_mu[$];
  bit want_sat[$];
  real want_time[$];
  int errors = 0;
  int outputs = 0;
  int saturated = 0;
  int step_flags = 0;
  int want_step_flags = 0;
  int since_symbol = -1;
  bit tone_on = 1'b0;
  real tone_freq = 0.0;
  real tone_worst = 0.0;

  function automatic longint round_even(longint sum, int drop);
    longint q;
    longint r;
    q = sum >>> drop;
    r = sum - (q <<< drop);
    if (r > (64'sd1 <<< (drop - 1)) || (r == (64'sd1 <<< (drop - 1)) && q[0])) q = q + 1;
    return q;
  endfunction

  function automatic int limit(longint value, output bit sat);
    longint top;
    top = (64'sd1 <<< (W - 1)) - 1;
    sat = 1'b0;
    if (value > top) begin
      sat = 1'b1;
      return int'(top);
    end
    if (value < -top - 1) begin
      sat = 1'b1;
      return int'(-top - 1);
    end
    return int'(value);
  endfunction

  // step = floor(2^64 / (word x 2^(k+5))), at most 2^34 - 1
  function automatic longint unsigned step_of(longint unsigned word, int k);
    longint unsigned divisor;
    longint unsigned q;
    divisor = word << (k + 5);
    if (divisor == 0) return STEP_TOP;
    q = 64'hFFFF_FFFF_FFFF_FFFF / divisor;
    if ((divisor & (divisor - 1)) == 0) q = q + 1;
    if (q > STEP_TOP || q == 0) return STEP_TOP;
    return q;
  endfunction

  // y(mu) = (c2 mu + c1) mu + x(0), c2 and c1 of the parabolic interpolator with alpha one half
  function automatic int interpolate(int p[4], int mu_odd, output bit sat);
    longint c2;
    longint c1;
    longint horner;
    c2 = longint'(p[3]) - p[2] - p[1] + p[0];
    c1 = 3 * longint'(p[1]) - p[3] - p[2] - p[0];
    horner = 4 * c1 + round_even(c2 * mu_odd, 15);
    return limit(round_even((longint'(p[2]) <<< 20) + horner * mu_odd, 20), sat);
  endfunction

  task automatic model_reset();
    model_acc   = 2 * ONE;
    model_phase = 0;
    model_count = 0;
    for (int n = 0; n < 4; n++) begin
      line_i[n] = 0;
      line_q[n] = 0;
    end
  endtask

  task automatic model_strobe(int value_i, int value_q, int correction);
    longint step_sum;
    int mu;
    bit sat_i;
    bit sat_q;
    for (int n = 3; n > 0; n--) begin
      line_i[n] = line_i[n-1];
      line_q[n] = line_q[n-1];
    end
    line_i[0] = value_i;
    line_q[0] = value_q;
    if (model_acc < ONE) begin
      step_sum = longint'(model_step) + correction;
      if (step_sum < longint'(ONE)) begin
        step_sum = ONE;
        want_step_flags++;
      end else if (step_sum > longint'(STEP_TOP)) begin
        step_sum = STEP_TOP;
        want_step_flags++;
      end
      mu = int'(model_acc >> 16);
      want_i.push_back(interpolate(line_i, 2 * mu + 1, sat_i));
      want_q.push_back(interpolate(line_q, 2 * mu + 1, sat_q));
      want_sat.push_back(sat_i | sat_q);
      want_sym.push_back(model_phase == 0);
      want_mu.push_back(mu);
      want_time.push_back(model_count - 2 + real'(model_acc) / real'(ONE));
      model_phase = (model_phase + 1) % 4;
      model_acc   = model_acc + step_sum - ONE;
    end else begin
      model_acc = model_acc - ONE;
    end
    model_count++;
  endtask

  // A word changed in mid-stream applies to strobes sampled from 68 edges after the change,
  // once the division has run (65 clocks) and the step is loaded.
  bit change_pending = 1'b0;
  int change_edges = 0;
  longint unsigned change_step;

  task automatic tick();
    @(posedge clk);
    if (change_pending) change_edges++;
  endtask

  task automatic drive(input int value_i, input int value_q, input int correction, input int gap);
    if (change_pending && change_edges >= 67) begin
      model_step = change_step;
      change_pending = 1'b0;
    end
    model_strobe(value_i, value_q, correction);
    in_i <= W'(value_i);
    in_q <= W'(value_q);
    corr <= 24'(correction);
    in_valid <= 1'b1;
    tick();
    in_valid <= 1'b0;
    repeat (gap - 1) tick();
  endtask

  always @(posedge clk) begin
    if (rst_n && step_sat) step_flags++;
    if (rst_n && out_valid) begin
      outputs++;
      if (out_sat) saturated++;
      if (want_i.size() == 0) begin
        $display("TEST FAILED: sctc_farrow: output with none expected");
        $fatal(1, "farrow");
      end else begin
        if (out_i !== want_i[0] || out_q !== want_q[0] || out_sat !== want_sat[0] ||
            out_sym !== want_sym[0] || out_mu !== want_mu[0]) begin
          errors++;
          if (errors < 10)
            $display(
                "mismatch: got %0d %0d sat %0d sym %0d mu %0d, want %0d %0d sat %0d sym %0d mu %0d",
                out_i,
                out_q,
                out_sat,
                out_sym,
                out_mu,
                want_i[0],
                want_q[0],
                want_sat[0],
                want_sym[0],
                want_mu[0]
            );
        end

        // four outputs a symbol
        if (out_sym) begin
          if (since_symbol >= 0 && since_symbol != 4) begin
            errors++;
            $display("sctc_farrow: %0d outputs in a symbol", since_symbol);
          end
          since_symbol = 1;
        end else if (since_symbol >= 0) begin
          since_symbol++;
        end else begin
          errors++;
          $display("sctc_farrow: first output after reset is not a symbol instant");
          since_symbol = 1;
        end

        // tone against its exact value at the output instant
        if (tone_on && want_time[0] >= 2.0) begin
          real re;
          real im;
          real err;
          re  = TONE_AMPLITUDE * $cos(2.0 * PI * tone_freq * want_time[0]);
          im  = TONE_AMPLITUDE * $sin(2.0 * PI * tone_freq * want_time[0]);
          err = $sqrt((out_i - re) ** 2 + (out_q - im) ** 2) / TONE_AMPLITUDE;
          if (err > tone_worst) tone_worst = err;
        end
        void'(want_i.pop_front());
        void'(want_q.pop_front());
        void'(want_sat.pop_front());
        void'(want_sym.pop_front());
        void'(want_mu.pop_front());
        void'(want_time.pop_front());
      end
    end
  end

  task automatic restart();
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    model_reset();
    model_step = ONE;
    want_i.delete();
    want_q.delete();
    want_sat.delete();
    want_sym.delete();
    want_mu.delete();
    want_time.delete();
    since_symbol = -1;
    rst_n <= 1'b1;
  endtask

  // new word and k, then time for the division before the next strobe
  task automatic configure(int word, int k);
    sym_freq <= word;
    far_k <= 3'(k);
    repeat (SETTLE) @(posedge clk);
    model_step = step_of(longint'(word), k);
  endtask

  task automatic drain(string what);
    repeat (16) @(posedge clk);
    if (want_i.size() != 0) begin
      $display("TEST FAILED: sctc_farrow: %0d outputs missing after %s", want_i.size(), what);
      $fatal(1, "farrow");
    end
  endtask

  // 0 fixed, 1 plus 200 ppm, 2 minus 200 ppm, 3 ramp over the segment, 4 stepped halfway
  function automatic int correction_at(int mode, int n, real step);
    real ppm;
    case (mode)
      1: ppm = 200.0;
      2: ppm = -200.0;
      3: ppm = -200.0 + 400.0 * n / (SEGMENT - 1);
      4: ppm = (n < SEGMENT / 2) ? -200.0 : 200.0;
      default: ppm = 0.0;
    endcase
    return int'(step * ppm * 1.0e-6);
  endfunction

  // outputs in a segment against its rate in floating point
  task automatic run_rate(int word, int k, int mode, bit full_scale);
    real step;
    real expect_outputs;
    int  first;
    int  top;
    int  c;
    top = (1 <<< (W - 1)) - 1;
    step = 2.0 ** 64 / (real'(word) * 2.0 ** (k + 5));
    expect_outputs = 0.0;
    first = outputs + want_i.size();
    for (int n = 0; n < SEGMENT; n++) begin
      c = correction_at(mode, n, step);
      expect_outputs += 2.0 ** 32 / (step + c);
      if (full_scale)
        drive($urandom_range(2 * top + 1) - top - 1, $urandom_range(2 * top + 1) - top - 1, c,
              8 + $urandom_range(3));
      else
        drive($urandom_range(60000) - 30000, $urandom_range(60000) - 30000, c, 8 + $urandom_range(3
              ));
    end
    drain("a rate segment");
    if (outputs - first - expect_outputs > 2.0 || outputs - first - expect_outputs < -2.0) begin
      $display("TEST FAILED: sctc_farrow: %0d outputs for %0d inputs at word %0d k %0d, want %.1f",
               outputs - first, SEGMENT, word, k, expect_outputs);
      $fatal(1, "farrow");
    end
  endtask

  task automatic run_tone(int word, int k, int which);
    restart();
    configure(word, k);
    tone_freq = TONE_FREQ[which];
    tone_worst = 0.0;
    tone_on = 1'b1;
    for (int n = 0; n < SEGMENT; n++)
      drive(int'($floor(TONE_AMPLITUDE * $cos(2.0 * PI * tone_freq * n) + 0.5)), int'($floor(
            TONE_AMPLITUDE * $sin(2.0 * PI * tone_freq * n) + 0.5)), correction_at(
            3, n, 2.0 ** 64 / (real'(word) * 2.0 ** (k + 5))), 8 + $urandom_range(3));
    drain("a tone");
    tone_on = 1'b0;
    $display("sctc_farrow: tone %.2f at word %0d k %0d, largest error %.2f dB", tone_freq, word, k,
             20.0 * $log10(tone_worst));
    if (20.0 * $log10(tone_worst) > TONE_LIMIT_DB[which]) begin
      $display("TEST FAILED: sctc_farrow: tone error %.2f dB over %.1f dB", 20.0 * $log10
               (tone_worst), TONE_LIMIT_DB[which]);
      $fatal(1, "farrow");
    end
  endtask

  // r = 2^29 / (2^k word): 4.002 at k 1 and 2, 5.3 at k 3, 8.0 at k 0 and 6
  int words[5] = '{67074982, 33537491, 12662389, 67108864, 1048576};
  int ks[5] = '{1, 2, 3, 0, 6};

  initial begin
    model_reset();
    model_step = ONE;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (SETTLE) @(posedge clk);
    if (outputs != 0) begin
      $display("TEST FAILED: sctc_farrow: output without input after reset");
      $fatal(1, "farrow");
    end

    for (int r = 0; r < 5; r++) begin
      configure(words[r], ks[r]);
      for (int mode = 0; mode < 5; mode++) run_rate(words[r], ks[r], mode, mode == 0);
      run_tone(words[r], ks[r], r % 2);
      run_tone(words[r], ks[r], 1 - r % 2);
    end

    // word and k changed while the strobes go on
    restart();
    configure(words[2], ks[2]);
    for (int n = 0; n < 300; n++) drive($urandom_range(60000) - 30000, 0, 0, 8 + $urandom_range(3));
    sym_freq <= words[1];
    far_k <= 3'(ks[1]);
    change_step = step_of(longint'(words[1]), ks[1]);
    change_edges = 0;
    change_pending = 1'b1;
    run_rate(words[1], ks[1], 0, 1'b0);

    // the same at every phase of the strobes against the change, between 5.3 and 8.0
    for (int offset = 0; offset < 16; offset++) begin
      sym_freq <= words[2+offset%2];
      far_k <= 3'(ks[2+offset%2]);
      change_step = step_of(longint'(words[2+offset%2]), ks[2+offset%2]);
      change_edges = 0;
      change_pending = 1'b1;
      repeat (offset % 8) tick();
      for (int n = 0; n < 40; n++) drive($urandom_range(60000) - 30000, 0, 0, 8);
    end
    drain("changes of the word");
    if (change_pending) begin
      $display("TEST FAILED: sctc_farrow: new step never applied");
      $fatal(1, "farrow");
    end

    // a correction that asks for more than one output an input is held at one
    restart();
    configure(words[0], ks[0]);
    for (int n = 0; n < 200; n++) drive($urandom_range(60000) - 30000, 0, -(1 << 23), 8);
    drain("the step limit");
    if (want_step_flags == 0) begin
      $display("TEST FAILED: sctc_farrow: step limit not reached");
      $fatal(1, "farrow");
    end

    // reset in mid-stream, with outputs in flight
    restart();
    configure(words[2], ks[2]);
    for (int n = 0; n < 300; n++) drive($urandom_range(60000) - 30000, 0, 0, 8);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    restart();
    repeat (SETTLE) @(posedge clk);
    if (want_i.size() != 0 || since_symbol != -1) begin
      $display("TEST FAILED: sctc_farrow: output after reset without input");
      $fatal(1, "farrow");
    end
    configure(words[2], ks[2]);
    run_rate(words[2], ks[2], 3, 1'b0);

    if (step_flags != want_step_flags) begin
      $display("TEST FAILED: sctc_farrow: %0d step limit flags, want %0d", step_flags,
               want_step_flags);
      $fatal(1, "farrow");
    end
    if (saturated == 0) begin
      $display("TEST FAILED: sctc_farrow: no saturated output");
      $fatal(1, "farrow");
    end
    if (errors != 0) begin
      $display("TEST FAILED: sctc_farrow: %0d mismatches in %0d outputs", errors, outputs);
      $fatal(1, "farrow");
    end
    $display("sctc_farrow: %0d outputs, %0d saturated, %0d step limits, %0d clocks", outputs,
             saturated, step_flags, cycles);
    $display("TEST PASSED: sctc_farrow");
    $finish;
  end

endmodule
