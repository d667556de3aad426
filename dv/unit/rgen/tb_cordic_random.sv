// rbx_cordic against atan2: random and corner vectors, latency and the rounded angle (0.14 M clocks)
module tb_cordic_random;

  localparam int TRIALS = 60000;
  localparam int LAT = 18;
  // vectors in back-to-back clocks, and a quarter of them after a gap
  localparam int SPACING = 1;
  localparam real LSB_PER_RAD = 65536.0 / 6.283185307179586;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #5 clk = ~clk;

  reg in_valid = 1'b0;
  reg signed [15:0] x = '0;
  reg signed [15:0] y = '0;
  wire out_valid;
  wire [15:0] phase;

  rbx_cordic #(
      .IN_W   (16),
      .PHASE_W(16),
      .ITER   (16)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .x        (x),
      .y        (y),
      .out_valid(out_valid),
      .phase    (phase)
  );

  int sent_x[$];
  int sent_y[$];
  longint sent_clock[$];
  longint tick = 0;
  int failures = 0;
  int checked = 0;

  // Rounding half to even leaves no bias, so the mean error of the random vectors against the exact
  // angle must stay within MAX_BIAS, many standard errors (about 0.002 LSB) away from zero.
  localparam real MAX_BIAS = 0.05;
  real bias_sum = 0.0;
  int bias_count = 0;
  int worst = 0;
  int small_worst = 0;

  always @(posedge clk) begin
    int vx;
    int vy;
    int want;
    int diff;
    longint when;
    tick <= tick + 1;
    if (rst_n && in_valid) begin
      sent_x.push_back(x);
      sent_y.push_back(y);
      sent_clock.push_back(tick);
    end
    if (rst_n && out_valid) begin
      vx   = sent_x.pop_front();
      vy   = sent_y.pop_front();
      when = sent_clock.pop_front();
      if (tick - when != LAT) begin
        failures++;
        $display("latency %0d, expected %0d", tick - when, LAT);
      end
      want = $rtoi($floor($atan2(vy, vx) * LSB_PER_RAD + 0.5));
      diff = 16'(phase - 16'(want));
      if (diff > 32767) diff = 65536 - diff;
      if (vx * vx + vy * vy >= 65536) begin
        if (diff > worst) worst = diff;
        if (diff > 1) begin
          failures++;
          if (failures < 10)
            $display("angle %0d for (%0d, %0d), expected %0d", phase, vx, vy, want);
        end
        checked++;
        // corners and axes repeat a few angles, so only the other vectors go into the mean
        if (vx != 0 && vy != 0 && vx != 32767 && vy != 32767 && vx != -32768 && vy != -32768) begin
          real exact;
          real err;
          exact = $atan2(vy, vx) * LSB_PER_RAD;
          err = $itor($signed(phase)) - exact;
          while (err > 32768.0) err -= 65536.0;
          while (err < -32768.0) err += 65536.0;
          bias_sum += err;
          bias_count++;
        end
      end else if (diff > small_worst) small_worst = diff;
    end
  end

  initial begin
    int r;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int n = 0; n < TRIALS; n++) begin
      @(posedge clk);
      in_valid <= 1'b0;
      repeat (SPACING - 1 + (($urandom_range(3, 0) == 0) ? $urandom_range(9, 1) : 0)) @(posedge clk);
      in_valid <= 1'b1;
      r = $urandom_range(9, 0);
      if (r == 0) begin
        // corners and axes at full scale
        x <= 16'(($urandom_range(2, 0) == 0) ? -32768 : ($urandom_range(1, 0) ? 32767 : 0));
        y <= 16'(($urandom_range(2, 0) == 0) ? -32768 : ($urandom_range(1, 0) ? 32767 : 0));
      end else if (r < 4) begin
        // small vectors
        x <= 16'($signed(10'($urandom)));
        y <= 16'($signed(10'($urandom)));
      end else begin
        x <= 16'($urandom);
        y <= 16'($urandom);
      end
    end
    @(posedge clk);
    in_valid <= 1'b0;
    repeat (LAT + 4) @(posedge clk);
    $display("%0d angles checked, worst %0d LSB at magnitude 256 or more, %0d LSB below", checked,
             worst, small_worst);
    $display("mean error %0.4f LSB over %0d random vectors", bias_sum / bias_count, bias_count);
    if (bias_sum / bias_count > MAX_BIAS || bias_sum / bias_count < -MAX_BIAS) begin
      $display("mean error beyond %0.2f LSB", MAX_BIAS);
      failures++;
    end
    if (failures == 0 && checked > 30000) begin
      $display("TEST PASSED: cordic_random");
      $finish;
    end else begin
      $display("TEST FAILED: cordic_random: %0d checks failed", failures);
      $fatal(1, "cordic_random");
    end
  end

endmodule
