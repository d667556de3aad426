// rbx_sctc_mf against an integer model, its impulse response, a noise-free SRRC stream and reset
// About 120,000 clocks.
module tb_sctc_mf;

  `include "rbx_sctc_defs.vh"

  localparam integer W = RBX_SCTC_FILT_W;
  localparam integer HALF = RBX_SCTC_MF_HALF;
  localparam integer TAPS = 2 * HALF + 1;
  localparam integer FRAC = RBX_SCTC_MF_COEF_FRAC;
  localparam integer WATCHDOG = 400000;
  localparam integer RANDOM_SAMPLES = 2400;
  localparam integer STREAM_SYMBOLS = 300;
  localparam real PI = 3.141592653589793;
  localparam real SQRT_HALF = 0.7071067811865476;
  localparam real AMPLITUDE = 32768.0;
  // Intersymbol interference of the pulses cut at six symbols on both sides, as a fraction of the
  // amplitude (0.82% at roll-off 0.35, 0.34% at 0.5), with the rounding of input and output.
  localparam real ISI_035 = 0.0083;
  localparam real ISI_050 = 0.0035;
  localparam real ROUND_LSB = 2.0;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #5 clk = ~clk;

  integer cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) begin
      $display("TEST FAILED: sctc_mf: watchdog after %0d clocks", WATCHDOG);
      $fatal(1, "watchdog");
    end
  end

  reg rolloff = 1'b0;
  reg in_valid = 1'b0;
  reg signed [W-1:0] in_i = '0;
  reg signed [W-1:0] in_q = '0;
  reg in_symbol = 1'b0;
  wire out_valid;
  wire signed [W-1:0] out_i;
  wire signed [W-1:0] out_q;
  wire out_symbol;
  wire out_sat;

  rbx_sctc_mf dut (
      .clk(clk),
      .rst_n(rst_n),
      .rolloff(rolloff),
      .in_valid(in_valid),
      .in_i(in_i),
      .in_q(in_q),
      .in_symbol(in_symbol),
      .out_valid(out_valid),
      .out_i(out_i),
      .out_q(out_q),
      .out_symbol(out_symbol),
      .out_sat(out_sat)
  );

  // taps from the pulse formula: unit energy a symbol, divided by the four samples a symbol
  int  coef [2][TAPS];
  real pulse[2][TAPS];

  function automatic real srrc_at(real a, real t);
    real x;
    real edge_sin;
    real edge_cos;
    real body_sin;
    real body_cos;
    if (t < 1e-9 && t > -1e-9) return 1.0 - a + 4.0 * a / PI;
    x = (t < 0.0 ? -t : t) - 1.0 / (4.0 * a);
    if (x < 1e-9 && x > -1e-9) begin
      edge_sin = $sin(PI / (4.0 * a));
      edge_cos = $cos(PI / (4.0 * a));
      return a * SQRT_HALF * ((1.0 + 2.0 / PI) * edge_sin + (1.0 - 2.0 / PI) * edge_cos);
    end
    body_sin = $sin(PI * t * (1.0 - a));
    body_cos = $cos(PI * t * (1.0 + a));
    return (body_sin + 4.0 * a * t * body_cos) / (PI * t * (1.0 - (4.0 * a * t) ** 2));
  endfunction

  function automatic longint round_even_real(real value);
    real base;
    real rest;
    base = $floor(value);
    rest = value - base;
    if (rest > 0.5 || (rest == 0.5 && longint'(base) % 2 != 0)) base = base + 1.0;
    return longint'(base);
  endfunction

  task automatic make_taps();
    real a;
    real energy;
    real scale;
    for (int r = 0; r < 2; r++) begin
      a = r ? 0.5 : 0.35;
      energy = 0.0;
      for (int t = 0; t < TAPS; t++) begin
        pulse[r][t] = srrc_at(a, (t - HALF) / 4.0);
        energy += pulse[r][t] ** 2;
      end
      scale = $sqrt(4.0 / energy);
      for (int t = 0; t < TAPS; t++) begin
        pulse[r][t] = pulse[r][t] * scale;
        coef[r][t]  = int'(round_even_real(pulse[r][t] / 4.0 * (2.0 ** FRAC)));
      end
    end
  endtask

  // model: history since reset, expected outputs in order
  int hist_i[$];
  int hist_q[$];
  bit hist_sym[$];
  int want_i[$];
  int want_q[$];
  bit want_kind[$];
  bit want_sat[$];
  int got_i[$];
  int got_q[$];
  bit got_kind[$];
  int errors = 0;
  int outputs = 0;
  int saturated = 0;
  int taps_seen = 0;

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

  function automatic int filter(ref int hist[$], input int select);
    longint sum;
    int n;
    sum = 0;
    n   = hist.size();
    for (int t = 0; t < TAPS; t++)
    if (n - 1 - t >= 0) sum += longint'(coef[select][t]) * hist[n-1-t];
    return round_even(sum, FRAC);
  endfunction

  // The centre is the sample 24 behind the newest. An output is due when the centre is a symbol
  // instant or the sample two after one.
  task automatic drive(input int value_i, input int value_q, input bit symbol, input int gap);
    bit sat_i;
    bit sat_q;
    int n;
    bit at_symbol;
    bit at_mid;
    hist_i.push_back(value_i);
    hist_q.push_back(value_q);
    hist_sym.push_back(symbol);
    n = hist_i.size();
    at_symbol = n > HALF && hist_sym[n-1-HALF];
    at_mid = n > HALF + 2 && hist_sym[n-3-HALF];
    if (at_symbol || at_mid) begin
      want_i.push_back(limit(filter(hist_i, rolloff), sat_i));
      want_q.push_back(limit(filter(hist_q, rolloff), sat_q));
      want_kind.push_back(at_symbol);
      want_sat.push_back(sat_i | sat_q);
    end
    in_i <= W'(value_i);
    in_q <= W'(value_q);
    in_symbol <= symbol;
    in_valid <= 1'b1;
    @(posedge clk);
    in_valid  <= 1'b0;
    in_symbol <= 1'b0;
    repeat (gap - 1) @(posedge clk);
  endtask

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      outputs++;
      if (out_sat) saturated++;
      if (want_i.size() == 0) begin
        $display("TEST FAILED: sctc_mf: output with none expected");
        $fatal(1, "mf");
      end else begin
        if (out_i !== want_i[0] || out_q !== want_q[0] || out_symbol !== want_kind[0] ||
            out_sat !== want_sat[0]) begin
          errors++;
          if (errors < 10)
            $display(
                "mismatch: got %0d %0d kind %0d sat %0d, want %0d %0d kind %0d sat %0d",
                out_i,
                out_q,
                out_symbol,
                out_sat,
                want_i[0],
                want_q[0],
                want_kind[0],
                want_sat[0]
            );
        end
        got_i.push_back(out_i);
        got_q.push_back(out_q);
        got_kind.push_back(out_symbol);
        void'(want_i.pop_front());
        void'(want_q.pop_front());
        void'(want_kind.pop_front());
        void'(want_sat.pop_front());
      end
    end
  end

  task automatic clear_model();
    hist_i.delete();
    hist_q.delete();
    hist_sym.delete();
    want_i.delete();
    want_q.delete();
    want_kind.delete();
    want_sat.delete();
    got_i.delete();
    got_q.delete();
    got_kind.delete();
  endtask

  task automatic restart();
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    clear_model();
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
  endtask

  task automatic drain();
    repeat (40) @(posedge clk);
    if (want_i.size() != 0) begin
      $display("TEST FAILED: sctc_mf: %0d outputs missing", want_i.size());
      $fatal(1, "mf");
    end
  endtask

  // impulse at sample 60 + shift, outputs centred on every even or odd sample around it
  task automatic impulse(input int select, input int shift, input int value);
    restart();
    rolloff <= select[0];
    for (int n = 0; n < 120; n++)
      drive(n == 60 + shift ? value : 0, n == 60 + shift ? -value : 0, n % 4 == 0, 16);
    drain();
    // outputs are centred on samples 0, 2, 4, ... so output m sits at sample 2m
    for (int m = 0; m < got_i.size(); m++) begin
      int t;
      int want;
      t = 60 + shift - 2 * m + HALF;
      if (t >= 0 && t < TAPS) begin
        want = round_even(longint'(coef[select][t]) * value, FRAC);
        if (got_i[m] != want || got_q[m] != -want) begin
          $display("TEST FAILED: sctc_mf: roll-off %0d tap %0d is %0d %0d, want %0d", select, t,
                   got_i[m], got_q[m], want);
          $fatal(1, "mf");
        end
        taps_seen++;
      end else if (got_i[m] != 0 || got_q[m] != 0) begin
        $display("TEST FAILED: sctc_mf: output %0d away from the impulse", m);
        $fatal(1, "mf");
      end
    end
  endtask

  // noise-free SRRC stream of random BPSK or QPSK symbols, worst error at the symbol instants
  real worst_isi[2];
  int  symbols_i[$];
  int  symbols_q[$];
  task automatic srrc_stream(input int select, input bit qpsk);
    real x_i;
    real x_q;
    real err;
    int  first;
    int  gap;
    restart();
    rolloff <= select[0];
    symbols_i.delete();
    symbols_q.delete();
    for (int k = 0; k < STREAM_SYMBOLS; k++) begin
      symbols_i.push_back($urandom_range(1) ? 1 : -1);
      symbols_q.push_back(qpsk ? ($urandom_range(1) ? 1 : -1) : 0);
    end
    for (int n = 0; n < 4 * STREAM_SYMBOLS; n++) begin
      x_i = 0.0;
      x_q = 0.0;
      for (int k = 0; k < STREAM_SYMBOLS; k++) begin
        int t;
        t = n - 4 * k + HALF;
        if (t >= 0 && t < TAPS) begin
          x_i += AMPLITUDE * symbols_i[k] * pulse[select][t];
          x_q += AMPLITUDE * symbols_q[k] * pulse[select][t];
        end
      end
      gap = $urandom_range(8, 20);
      drive(int'(round_even_real(x_i)), int'(round_even_real(x_q)), n % 4 == 0, gap);
    end
    drain();
    // the first and last 12 symbols see the edge of the stream
    first = 0;
    for (int m = 0; m < got_i.size(); m++) begin
      if (got_kind[m]) begin
        if (first >= 12 && first < STREAM_SYMBOLS - 12) begin
          err = got_i[m] - AMPLITUDE * symbols_i[first];
          if (err < 0.0) err = -err;
          if (err > worst_isi[select]) worst_isi[select] = err;
          err = got_q[m] - AMPLITUDE * symbols_q[first];
          if (err < 0.0) err = -err;
          if (err > worst_isi[select]) worst_isi[select] = err;
        end
        first++;
      end
    end
  endtask

  int top;

  initial begin
    make_taps();
    top = (1 <<< (W - 1)) - 1;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (20) @(posedge clk);
    if (outputs != 0) begin
      $display("TEST FAILED: sctc_mf: output without input after reset");
      $fatal(1, "mf");
    end

    // Impulse response at even and odd offsets, both roll-offs. An impulse of 2^11 puts every odd
    // tap on a tie of the rounding.
    for (int r = 0; r < 2; r++) begin
      impulse(r, 0, 16384);
      impulse(r, 1, 16384);
      impulse(r, 0, 2048);
      impulse(r, 1, 2048);
    end
    if (taps_seen != 4 * TAPS) begin
      $display("TEST FAILED: sctc_mf: %0d taps seen, want %0d", taps_seen, 4 * TAPS);
      $fatal(1, "mf");
    end

    // Random samples with strobes 8 to 24 clocks apart, full-scale runs, the roll-off changed
    // between bursts
    restart();
    for (int n = 0; n < RANDOM_SAMPLES; n++) begin
      if (n % 600 == 0) rolloff <= $urandom_range(1);
      if (n % 600 < 150)
        drive($urandom_range(2 * top + 1) - top - 1, $urandom_range(2 * top + 1) - top - 1,
              n % 4 == 1, $urandom_range(8, 24));
      else
        drive($urandom_range(40001) - 20000, $urandom_range(40001) - 20000, n % 4 == 1,
              $urandom_range(8, 24));
    end
    // a pattern that follows the signs of the taps saturates both ends
    rolloff <= 1'b0;
    for (int n = 0; n < 2 * TAPS; n++) begin
      int s;
      s = coef[0][TAPS-1-(n%TAPS)] < 0 ? -top - 1 : top;
      drive(s, -s - 1, n % 4 == 1, 8);
    end
    drain();

    // noise-free symbol streams
    worst_isi[0] = 0.0;
    worst_isi[1] = 0.0;
    for (int r = 0; r < 2; r++) begin
      srrc_stream(r, 1'b0);
      srrc_stream(r, 1'b1);
    end
    $display(
        "worst symbol-instant error %.1f LSB at roll-off 0.35, %.1f LSB at 0.5 (amplitude %.0f)",
        worst_isi[0], worst_isi[1], AMPLITUDE);
    if (worst_isi[0] > ISI_035 * AMPLITUDE + ROUND_LSB || worst_isi[1] > ISI_050 * AMPLITUDE +
        ROUND_LSB) begin
      $display("TEST FAILED: sctc_mf: intersymbol interference above the truncated pulses'");
      $fatal(1, "mf");
    end

    // reset in mid-stream, with a computation in flight, then the first samples after it
    restart();
    for (int n = 0; n < 40; n++) drive($urandom_range(40001) - 20000, 5000, n % 4 == 2, 8);
    drive(1000, 1000, 1'b0, 3);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    clear_model();
    rst_n <= 1'b1;
    @(posedge clk);
    for (int n = 0; n < 60; n++) drive($urandom_range(40001) - 20000, -7000, n % 4 == 0, 8);
    drain();

    if (errors != 0) begin
      $display("TEST FAILED: sctc_mf: %0d outputs off the model", errors);
      $fatal(1, "mf");
    end
    if (saturated == 0) begin
      $display("TEST FAILED: sctc_mf: no saturated output seen");
      $fatal(1, "mf");
    end
    $display("%0d outputs checked, %0d saturated", outputs, saturated);
    $display("TEST PASSED: sctc_mf");
    $finish;
  end

endmodule
