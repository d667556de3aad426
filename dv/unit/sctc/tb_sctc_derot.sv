// rbx_sctc_derot against an integer model of the NCO and complex multiply, tones to DC, and reset
// About 60,000 clocks.
module tb_sctc_derot;

  `include "rbx_defs.vh"
  `include "rbx_sctc_defs.vh"

  localparam integer W = RBX_SCTC_FILT_W;
  localparam integer WATCHDOG = 200000;
  localparam integer RANDOM_SAMPLES = 3000;
  localparam integer TONE_SAMPLES = 1500;
  localparam integer TONE_SKIP = 4;
  localparam real PI = 3.141592653589793;
  localparam real TONE_AMPLITUDE = 20000.0;
  // output in quarter LSB of the input: 2 input LSB from each sample to the mean
  localparam real TONE_SPREAD = 8.0;
  localparam real TONE_GAIN_TOL = 4.0;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #5 clk = ~clk;

  integer cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) begin
      $display("TEST FAILED: sctc_derot: watchdog after %0d clocks", WATCHDOG);
      $fatal(1, "watchdog");
    end
  end

  reg freq_load = 1'b0;
  reg [39:0] freq_word = '0;
  wire [39:0] derot_freq;
  reg in_valid = 1'b0;
  reg signed [15:0] in_i = '0;
  reg signed [15:0] in_q = '0;
  wire out_valid;
  wire signed [W-1:0] out_i;
  wire signed [W-1:0] out_q;
  wire out_sat;

  rbx_sctc_derot dut (
      .clk(clk),
      .rst_n(rst_n),
      .freq_load(freq_load),
      .freq_word(freq_word),
      .derot_freq(derot_freq),
      .in_valid(in_valid),
      .in_i(in_i),
      .in_q(in_q),
      .out_valid(out_valid),
      .out_i(out_i),
      .out_q(out_q),
      .out_sat(out_sat)
  );

  // reference sin/cos, the shared unit with its own tests, fed the model's phase
  reg [RBX_TRIG_PHASE_W-1:0] ref_phase = '0;
  wire signed [RBX_TRIG_W-1:0] ref_sin;
  wire signed [RBX_TRIG_W-1:0] ref_cos;

  rbx_sincos #(
      .PHASE_W(RBX_TRIG_PHASE_W),
      .OUT_W  (RBX_TRIG_W)
  ) u_ref (
      .clk  (clk),
      .rst_n(rst_n),
      .phase(ref_phase),
      .sin  (ref_sin),
      .cos  (ref_cos)
  );

  // model: the phase adds the word held before each edge, and a strobe samples that phase
  reg [39:0] model_phase = '0;
  reg [39:0] model_freq = '0;
  reg [RBX_SINCOS_LAT:0] model_pipe = '0;
  int pend_i[$];
  int pend_q[$];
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

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_phase <= '0;
      model_freq  <= '0;
      model_pipe  <= '0;
      ref_phase   <= '0;
    end else begin
      model_phase <= model_phase + model_freq;
      if (freq_load) model_freq <= freq_word;
      model_pipe <= {model_pipe[RBX_SINCOS_LAT-1:0], in_valid};
      if (in_valid) begin
        ref_phase <= model_phase[39-:RBX_TRIG_PHASE_W];
        pend_i.push_back(in_i);
        pend_q.push_back(in_q);
      end
      if (model_pipe[RBX_SINCOS_LAT]) begin
        int x_i;
        int x_q;
        bit sat_i;
        bit sat_q;
        int drop;
        drop = RBX_TRIG_W - 1 - RBX_SCTC_FRAC_W;
        x_i  = pend_i.pop_front();
        x_q  = pend_q.pop_front();
        want_i.push_back(
            limit(round_even(longint'(x_i) * ref_cos + longint'(x_q) * ref_sin, drop), sat_i));
        want_q.push_back(
            limit(round_even(longint'(x_q) * ref_cos - longint'(x_i) * ref_sin, drop), sat_q));
        want_sat.push_back(sat_i | sat_q);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      outputs++;
      if (out_sat) saturated++;
      if (want_i.size() == 0) begin
        $display("TEST FAILED: sctc_derot: output with none expected");
        $fatal(1, "derot");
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

  task automatic drive(input int value_i, input int value_q, input int gap);
    in_i <= 16'(value_i);
    in_q <= 16'(value_q);
    in_valid <= 1'b1;
    @(posedge clk);
    in_valid <= 1'b0;
    repeat (gap - 1) @(posedge clk);
  endtask

  task automatic load(input logic [39:0] word);
    freq_word <= word;
    freq_load <= 1'b1;
    @(posedge clk);
    freq_load <= 1'b0;
  endtask

  task automatic drain();
    repeat (20) @(posedge clk);
    if (want_i.size() != 0 || pend_i.size() != 0) begin
      $display("TEST FAILED: sctc_derot: outputs missing");
      $fatal(1, "derot");
    end
    got_i.delete();
    got_q.delete();
  endtask

  // a tone on the 8 Msps strobe at the frequency of the word, which must come out at DC
  task automatic tone(input longint word, input real start);
    real step;
    real mean_i;
    real mean_q;
    real spread;
    real gain;
    step = 2.0 * PI * 8.0 * real'(word) / 2.0 ** 40;
    load(40'(word));
    repeat (3) @(posedge clk);
    got_i.delete();
    got_q.delete();
    for (int n = 0; n < TONE_SAMPLES; n++)
      drive(int'($floor(TONE_AMPLITUDE * $cos(start + step * n) + 0.5)), int'($floor(
            TONE_AMPLITUDE * $sin(start + step * n) + 0.5)), 8);
    repeat (20) @(posedge clk);
    mean_i = 0.0;
    mean_q = 0.0;
    for (int n = TONE_SKIP; n < got_i.size(); n++) begin
      mean_i += got_i[n];
      mean_q += got_q[n];
    end
    mean_i /= got_i.size() - TONE_SKIP;
    mean_q /= got_i.size() - TONE_SKIP;
    spread = 0.0;
    for (int n = TONE_SKIP; n < got_i.size(); n++) begin
      real d;
      d = $sqrt((got_i[n] - mean_i) ** 2 + (got_q[n] - mean_q) ** 2);
      if (d > spread) spread = d;
    end
    gain = $sqrt(mean_i ** 2 + mean_q ** 2);
    $display("word %0d (%.1f Hz): DC %.2f %.2f, largest distance from it %.2f", word,
             real'(word) * 64.0e6 / 2.0 ** 40, mean_i, mean_q, spread);
    if (spread > TONE_SPREAD) begin
      $display("TEST FAILED: sctc_derot: output not at DC");
      $fatal(1, "derot");
    end
    if (gain - 4.0 * TONE_AMPLITUDE * 32767.0 / 32768.0 > TONE_GAIN_TOL ||
        4.0 * TONE_AMPLITUDE * 32767.0 / 32768.0 - gain > TONE_GAIN_TOL) begin
      $display("TEST FAILED: sctc_derot: DC amplitude %.2f", gain);
      $fatal(1, "derot");
    end
    drain();
  endtask

  initial begin
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (30) @(posedge clk);
    if (outputs != 0) begin
      $display("TEST FAILED: sctc_derot: output without input after reset");
      $fatal(1, "derot");
    end

    // first samples after reset, with the NCO at zero
    for (int n = 0; n < 8; n++)
    drive($urandom_range(65535) - 32768, $urandom_range(65535) - 32768, 8);
    drain();

    // random samples and words, strobes five to twelve clocks apart
    for (int n = 0; n < RANDOM_SAMPLES; n++) begin
      if (n % 97 == 0) load({$urandom, $urandom});
      drive($urandom_range(65535) - 32768, $urandom_range(65535) - 32768, $urandom_range(5, 12));
    end
    drain();
    if (derot_freq !== model_freq) begin
      $display("TEST FAILED: sctc_derot: frequency readback");
      $fatal(1, "derot");
    end

    // tones at +150.15 kHz, -200 kHz and 1 Hz
    tone(longint'($floor(150150.0 * 2.0 ** 40 / 64.0e6 + 0.5)), 0.3);
    tone(-longint'($floor(200000.0 * 2.0 ** 40 / 64.0e6 + 0.5)), 2.0);
    tone(17180, -1.0);

    // reset in mid-stream
    load(40'h0123456789);
    for (int n = 0; n < 20; n++) drive($urandom_range(65535) - 32768, 1000, 8);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    pend_i.delete();
    pend_q.delete();
    want_i.delete();
    want_q.delete();
    want_sat.delete();
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    if (derot_freq !== 40'd0) begin
      $display("TEST FAILED: sctc_derot: word not cleared by reset");
      $fatal(1, "derot");
    end
    load(40'h0000400000);
    for (int n = 0; n < 30; n++) drive($urandom_range(65535) - 32768, -3000, 6);
    drain();

    if (errors != 0) begin
      $display("TEST FAILED: sctc_derot: %0d outputs off the model", errors);
      $fatal(1, "derot");
    end
    if (saturated == 0) begin
      $display("TEST FAILED: sctc_derot: no saturated output seen");
      $fatal(1, "derot");
    end
    $display("%0d outputs checked, %0d saturated", outputs, saturated);
    $display("TEST PASSED: sctc_derot");
    $finish;
  end

endmodule
