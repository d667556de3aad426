// rbx_mul against the integer product for several shapes and latencies
module tb_mul_random;

  localparam integer TRIALS = 20000;
  localparam integer WATCHDOG = TRIALS + 100;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #5 clk = ~clk;

  integer cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) begin
      $display("TEST FAILED: mul_random: watchdog after %0d clocks", WATCHDOG);
      $fatal(1, "watchdog");
    end
  end

  reg                valid = 1'b0;
  reg signed  [39:0] a40 = '0;
  reg signed  [12:0] b13 = '0;
  reg signed  [15:0] a16 = '0;
  reg signed  [15:0] b16 = '0;
  reg signed  [12:0] a13 = '0;
  reg signed  [10:0] b11 = '0;
  reg signed  [23:0] a24 = '0;
  reg signed  [20:0] b21 = '0;
  wire signed [52:0] p_a;
  wire signed [31:0] p_b;
  wire signed [23:0] p_c;
  wire signed [44:0] p_d;
  wire               v_a;
  wire               v_b;
  wire               v_c;
  wire               v_d;

  rbx_mul #(
      .A_W(40),
      .B_W(13),
      .STAGES(3)
  ) dut_a (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(valid),
      .a(a40),
      .b(b13),
      .out_valid(v_a),
      .p(p_a)
  );

  rbx_mul #(
      .A_W(16),
      .B_W(16),
      .STAGES(5)
  ) dut_b (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(valid),
      .a(a16),
      .b(b16),
      .out_valid(v_b),
      .p(p_b)
  );

  rbx_mul #(
      .A_W(13),
      .B_W(11),
      .STAGES(2)
  ) dut_c (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(valid),
      .a(a13),
      .b(b11),
      .out_valid(v_c),
      .p(p_c)
  );

  rbx_mul #(
      .A_W(24),
      .B_W(21),
      .STAGES(4)
  ) dut_d (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(valid),
      .a(a24),
      .b(b21),
      .out_valid(v_d),
      .p(p_d)
  );

  // expected products, indexed by the clock they were driven in
  reg signed [52:0] want_a[0:TRIALS-1];
  reg signed [31:0] want_b[0:TRIALS-1];
  reg signed [23:0] want_c[0:TRIALS-1];
  reg signed [44:0] want_d[0:TRIALS-1];
  integer n;

  // idx counts the edges since the first operands; a product appears latency edges after its operands
  task automatic check(input integer idx, input integer latency);
    begin
      if (idx - latency >= 0) begin
        if (latency == 3 && (p_a !== want_a[idx-3] || !v_a)) begin
          $display("TEST FAILED: mul_random: 40x13 product %0d, want %0d", p_a, want_a[idx-3]);
          $fatal(1, "mul");
        end
        if (latency == 5 && (p_b !== want_b[idx-5] || !v_b)) begin
          $display("TEST FAILED: mul_random: 16x16 product %0d, want %0d", p_b, want_b[idx-5]);
          $fatal(1, "mul");
        end
        if (latency == 4 && (p_d !== want_d[idx-4] || !v_d)) begin
          $display("TEST FAILED: mul_random: 24x21 product %0d, want %0d", p_d, want_d[idx-4]);
          $fatal(1, "mul");
        end
        if (latency == 2 && (p_c !== want_c[idx-2] || !v_c)) begin
          $display("TEST FAILED: mul_random: 13x11 product %0d, want %0d", p_c, want_c[idx-2]);
          $fatal(1, "mul");
        end
      end
    end
  endtask

  initial begin
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk) #1;
    if (v_a || v_b || v_c || v_d) begin
      $display("TEST FAILED: mul_random: valid out of reset");
      $fatal(1, "mul");
    end
    for (n = 0; n < TRIALS; n = n + 1) begin
      a40 = {$urandom, $urandom};
      b13 = 13'($urandom);
      a16 = 16'($urandom);
      b16 = 16'($urandom);
      a13 = 13'($urandom);
      b11 = 11'($urandom);
      a24 = 24'($urandom);
      b21 = 21'($urandom);
      // corners
      if (n == 10) begin
        a40 = {1'b1, 39'd0};
        b13 = {1'b1, 12'd0};
        a16 = 16'sh8000;
        b16 = 16'sh8000;
        a13 = 13'sh1000;
        b11 = 11'sh400;
        a24 = 24'sh800000;
        b21 = 21'sh100000;
      end
      want_a[n] = a40 * b13;
      want_b[n] = a16 * b16;
      want_c[n] = a13 * b11;
      want_d[n] = a24 * b21;
      valid = 1'b1;
      @(posedge clk) #1;
      check(n + 1, 2);
      check(n + 1, 3);
      check(n + 1, 4);
      check(n + 1, 5);
    end
    $display("TEST PASSED: mul_random");
    $finish;
  end

endmodule
