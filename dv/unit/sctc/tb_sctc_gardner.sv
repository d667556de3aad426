// rbx_sctc_gardner against an integer model, and its S-curve behind rbx_sctc_mf
// About 420,000 clocks.
module tb_sctc_gardner;

  `include "rbx_sctc_defs.vh"

  localparam integer W = RBX_SCTC_FILT_W;
  localparam integer OUT_W = RBX_SCTC_TED_W;
  localparam integer HALF = RBX_SCTC_MF_HALF;
  localparam integer WATCHDOG = 1500000;
  localparam integer RANDOM_SYMBOLS = 3000;
  localparam integer CURVE_SYMBOLS = 400;
  localparam integer OFFSETS = 7;
  localparam real PI = 3.141592653589793;
  localparam real SQRT_HALF = 0.7071067811865476;
  localparam real AMPLITUDE = 32768.0;
  // zero of the S-curve within 0.01 symbol, a third of the smallest planned timing jitter
  localparam real ZERO_TOL = 0.01;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #5 clk = ~clk;

  integer cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) begin
      $display("TEST FAILED: sctc_gardner: watchdog after %0d clocks", WATCHDOG);
      $fatal(1, "watchdog");
    end
  end

  // detector alone, or behind the matched filter
  reg chain = 1'b0;
  reg qpsk = 1'b1;
  reg rolloff = 1'b0;
  reg drive_valid = 1'b0;
  reg signed [W-1:0] drive_i = '0;
  reg signed [W-1:0] drive_q = '0;
  reg drive_symbol = 1'b0;
  wire mf_valid;
  wire signed [W-1:0] mf_i;
  wire signed [W-1:0] mf_q;
  wire mf_symbol;
  wire mf_sat;
  wire out_valid;
  wire signed [OUT_W-1:0] out_error;

  rbx_sctc_mf u_mf (
      .clk(clk),
      .rst_n(rst_n),
      .rolloff(rolloff),
      .in_valid(chain & drive_valid),
      .in_i(drive_i),
      .in_q(drive_q),
      .in_symbol(drive_symbol),
      .out_valid(mf_valid),
      .out_i(mf_i),
      .out_q(mf_q),
      .out_symbol(mf_symbol),
      .out_sat(mf_sat)
  );

  wire ted_valid = chain ? mf_valid : drive_valid;
  wire [W-1:0] ted_i = chain ? mf_i : drive_i;
  wire [W-1:0] ted_q = chain ? mf_q : drive_q;
  wire ted_symbol = chain ? mf_symbol : drive_symbol;

  rbx_sctc_gardner dut (
      .clk(clk),
      .rst_n(rst_n),
      .qpsk(qpsk),
      .in_valid(ted_valid),
      .in_i(ted_i),
      .in_q(ted_q),
      .in_symbol(ted_symbol),
      .out_valid(out_valid),
      .out_error(out_error)
  );

  // model, fed from what enters the detector
  int prev_i;
  int prev_q;
  int mid_i;
  int mid_q;
  bit have_prev;
  bit have_mid;
  longint want[$];
  longint got[$];
  int errors = 0;
  int outputs = 0;
  longint largest = 0;

  function automatic longint round_even(longint sum, int drop);
    longint q;
    longint r;
    q = sum >>> drop;
    r = sum - (q <<< drop);
    if (r > (64'sd1 <<< (drop - 1)) || (r == (64'sd1 <<< (drop - 1)) && q[0])) q = q + 1;
    return q;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      have_prev = 1'b0;
      have_mid  = 1'b0;
      want.delete();
    end else if (ted_valid) begin
      if (ted_symbol) begin
        if (have_mid) begin
          longint sum;
          sum = longint'(mid_i) * (prev_i - $signed(ted_i));
          if (qpsk) sum += longint'(mid_q) * (prev_q - $signed(ted_q));
          want.push_back(round_even(sum, RBX_SCTC_TED_DROP));
        end
        prev_i = $signed(ted_i);
        prev_q = $signed(ted_q);
        have_prev = 1'b1;
        have_mid = 1'b0;
      end else begin
        mid_i = $signed(ted_i);
        mid_q = $signed(ted_q);
        have_mid = have_prev;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      outputs++;
      if (want.size() == 0) begin
        $display("TEST FAILED: sctc_gardner: output with none expected");
        $fatal(1, "gardner");
      end else begin
        if (out_error !== OUT_W'(want[0]) || want[0] >= (64'sd1 <<< (OUT_W - 1)) ||
            want[0] < -(64'sd1 <<< (OUT_W - 1))) begin
          errors++;
          if (errors < 10) $display("mismatch: got %0d, want %0d", out_error, want[0]);
        end
        if (want[0] > largest) largest = want[0];
        if (-want[0] > largest) largest = -want[0];
        got.push_back(out_error);
        void'(want.pop_front());
      end
    end
  end

  task automatic restart();
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    got.delete();
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
  endtask

  task automatic drain();
    repeat (60) @(posedge clk);
    if (want.size() != 0) begin
      $display("TEST FAILED: sctc_gardner: %0d outputs missing", want.size());
      $fatal(1, "gardner");
    end
  endtask

  task automatic drive(input int value_i, input int value_q, input bit symbol, input int gap);
    drive_i <= W'(value_i);
    drive_q <= W'(value_q);
    drive_symbol <= symbol;
    drive_valid <= 1'b1;
    @(posedge clk);
    drive_valid  <= 1'b0;
    drive_symbol <= 1'b0;
    repeat (gap - 1) @(posedge clk);
  endtask

  function automatic int any_word(int top);
    return $urandom_range(2 * top + 1) - top - 1;
  endfunction

  // transmit pulse of unit energy a symbol at four samples a symbol
  real scale[2];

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

  task automatic make_scale();
    real energy;
    for (int r = 0; r < 2; r++) begin
      energy = 0.0;
      for (int t = -HALF; t <= HALF; t++) energy += srrc_at(r ? 0.5 : 0.35, t / 4.0) ** 2;
      scale[r] = $sqrt(4.0 / energy);
    end
  endtask

  function automatic int rounded(real value);
    return int'($floor(value + 0.5));
  endfunction

  // Noise-free QPSK at a timing offset in symbols: the symbol k is centred at sample 4 (k + tau),
  // and the flags mark samples 4k, so a positive offset samples early and must give a positive
  // error.
  int symbols_i[$];
  int symbols_q[$];

  task automatic curve_point(input int select, input real tau, output real mean);
    real x_i;
    real x_q;
    real a;
    real sum;
    int  count;
    int  gap;
    restart();
    rolloff <= select[0];
    a = select ? 0.5 : 0.35;
    for (int n = 0; n < 4 * CURVE_SYMBOLS; n++) begin
      x_i = 0.0;
      x_q = 0.0;
      for (int k = n / 4 - 8; k <= n / 4 + 8; k++) begin
        real t;
        t = n / 4.0 - k - tau;
        if (k >= 0 && k < CURVE_SYMBOLS && t <= 6.5 && t >= -6.5) begin
          x_i += AMPLITUDE * symbols_i[k] * scale[select] * srrc_at(a, t);
          x_q += AMPLITUDE * symbols_q[k] * scale[select] * srrc_at(a, t);
        end
      end
      gap = $urandom_range(8, 20);
      drive(rounded(x_i), rounded(x_q), n % 4 == 0, gap);
    end
    drain();
    // leave out the errors that see the edges of the stream
    sum   = 0.0;
    count = 0;
    for (int m = 10; m < got.size() - 10; m++) begin
      sum += $signed(OUT_W'(got[m]));
      count++;
    end
    mean = sum / count;
  endtask

  real taus [OFFSETS] = '{-0.375, -0.25, -0.0625, 0.0, 0.0625, 0.25, 0.375};
  real curve[OFFSETS];
  real zero;
  int  top;

  initial begin
    make_scale();
    top = (1 <<< (W - 1)) - 1;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (20) @(posedge clk);
    if (outputs != 0) begin
      $display("TEST FAILED: sctc_gardner: output without input after reset");
      $fatal(1, "gardner");
    end

    // Random words from the detector's own input, full-scale corners, BPSK and QPSK, strobes from
    // 8 to 24 clocks apart. Corners of opposite sign give the largest error.
    for (int k = 0; k < RANDOM_SYMBOLS; k++) begin
      if (k % 500 == 0) qpsk <= $urandom_range(1);
      if (k % 500 < 20) begin
        drive(k % 2 ? top : -top - 1, k % 2 ? top : -top - 1, 1'b1, $urandom_range(8, 24));
        drive(-top - 1, -top - 1, 1'b0, $urandom_range(8, 24));
      end else if (k % 500 < 100) begin
        drive(any_word(top), any_word(top), 1'b1, $urandom_range(8, 24));
        drive(any_word(top), any_word(top), 1'b0, $urandom_range(8, 24));
      end else begin
        drive(any_word(20000), any_word(20000), 1'b1, $urandom_range(8, 24));
        drive(any_word(20000), any_word(20000), 1'b0, $urandom_range(8, 24));
      end
    end
    // A difference of 2^16 puts the product of every mid value on a tie of the rounding.
    for (int k = 0; k < 16; k++) begin
      drive(65536, 0, 1'b1, 8);
      drive(k - 8, 0, 1'b0, 8);
      drive(0, 0, 1'b1, 8);
      drive(0, 0, 1'b0, 8);
    end
    // a symbol without a mid sample before it gives no error
    drive(1000, 1000, 1'b1, 8);
    drive(-1000, 1000, 1'b1, 8);
    drain();

    // reset in mid-stream, with a product in flight
    qpsk <= 1'b1;
    for (int k = 0; k < 20; k++) begin
      drive(any_word(20000), any_word(20000), 1'b1, 8);
      drive(any_word(20000), any_word(20000), 1'b0, 8);
    end
    drive(5000, 5000, 1'b1, 3);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    for (int k = 0; k < 20; k++) begin
      drive(any_word(20000), any_word(20000), 1'b0, 8);
      drive(any_word(20000), any_word(20000), 1'b1, 8);
    end
    drain();
    if (errors != 0) begin
      $display("TEST FAILED: sctc_gardner: %0d errors off the model", errors);
      $fatal(1, "gardner");
    end
    $display("%0d errors checked bit for bit, largest magnitude %0d", outputs, largest);

    // S-curve behind the matched filter, QPSK, both roll-offs
    chain <= 1'b1;
    qpsk  <= 1'b1;
    for (int k = 0; k < CURVE_SYMBOLS; k++) begin
      symbols_i.push_back($urandom_range(1) ? 1 : -1);
      symbols_q.push_back($urandom_range(1) ? 1 : -1);
    end
    for (int r = 0; r < 2; r++) begin
      for (int p = 0; p < OFFSETS; p++) begin
        curve_point(r, taus[p], curve[p]);
        $display("roll-off %s, offset %.4f symbol: mean error %.1f", r ? "0.5 " : "0.35", taus[p],
                 curve[p]);
        if ((taus[p] > 0.0 && curve[p] <= 0.0) || (taus[p] < 0.0 && curve[p] >= 0.0)) begin
          $display("TEST FAILED: sctc_gardner: S-curve sign wrong at offset %.4f", taus[p]);
          $fatal(1, "gardner");
        end
      end
      // zero crossing from the points either side of zero
      zero = curve[3] * 0.125 / (curve[2] - curve[4]);
      $display("roll-off %s: S-curve zero at %.4f symbol", r ? "0.5 " : "0.35", zero);
      if (zero > ZERO_TOL || zero < -ZERO_TOL) begin
        $display("TEST FAILED: sctc_gardner: S-curve zero off by more than %.3f symbol", ZERO_TOL);
        $fatal(1, "gardner");
      end
    end
    if (errors != 0) begin
      $display("TEST FAILED: sctc_gardner: %0d errors off the model", errors);
      $fatal(1, "gardner");
    end
    $display("%0d errors checked", outputs);
    $display("TEST PASSED: sctc_gardner");
    $finish;
  end

endmodule
