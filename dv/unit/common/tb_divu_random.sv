// rbx_divu against integer division on random operands, six shapes
module tb_divu_random;

  localparam integer TRIALS = 2000;
  localparam integer WATCHDOG = 6 * TRIALS * 40 + 1000;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #5 clk = ~clk;

  integer cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) begin
      $display("TEST FAILED: divu_random: watchdog after %0d clocks", WATCHDOG);
      $fatal(1, "watchdog");
    end
  end

  // shape A: the turnaround divider, 51 / 12 bits, 4 bits a clock
  reg         a_start = 1'b0;
  reg  [50:0] a_num = '0;
  reg  [11:0] a_den = '0;
  wire        a_busy;
  wire        a_done;
  wire [50:0] a_quo;
  wire [11:0] a_rem;

  rbx_divu #(
      .NUM_W(51),
      .DEN_W(12),
      .BITS_PER_CLK(4)
  ) dut_a (
      .clk  (clk),
      .rst_n(rst_n),
      .start(a_start),
      .num  (a_num),
      .den  (a_den),
      .busy (a_busy),
      .done (a_done),
      .quo  (a_quo),
      .rem  (a_rem)
  );

  // shape B: reciprocal style, 32 / 16 bits, one bit a clock
  reg         b_start = 1'b0;
  reg  [31:0] b_num = '0;
  reg  [15:0] b_den = '0;
  wire        b_busy;
  wire        b_done;
  wire [31:0] b_quo;
  wire [15:0] b_rem;

  rbx_divu #(
      .NUM_W(32),
      .DEN_W(16),
      .BITS_PER_CLK(1)
  ) dut_b (
      .clk  (clk),
      .rst_n(rst_n),
      .start(b_start),
      .num  (b_num),
      .den  (b_den),
      .busy (b_busy),
      .done (b_done),
      .quo  (b_quo),
      .rem  (b_rem)
  );

  // shape C: widths that do not divide evenly, 17 / 9 bits, 3 bits a clock
  reg         c_start = 1'b0;
  reg  [16:0] c_num = '0;
  reg  [ 8:0] c_den = '0;
  wire        c_busy;
  wire        c_done;
  wire [16:0] c_quo;
  wire [ 8:0] c_rem;

  rbx_divu #(
      .NUM_W(17),
      .DEN_W(9),
      .BITS_PER_CLK(3)
  ) dut_c (
      .clk  (clk),
      .rst_n(rst_n),
      .start(c_start),
      .num  (c_num),
      .den  (c_den),
      .busy (c_busy),
      .done (c_done),
      .quo  (c_quo),
      .rem  (c_rem)
  );

  // shape D: the turnaround divider, 52 / 12 bits, 3 bits a clock from side-by-side compares
  reg         d_start = 1'b0;
  reg  [51:0] d_num = '0;
  reg  [11:0] d_den = '0;
  wire        d_busy;
  wire        d_done;
  wire [51:0] d_quo;
  wire [11:0] d_rem;

  rbx_divu #(
      .NUM_W(52),
      .DEN_W(12),
      .BITS_PER_CLK(3),
      .PARALLEL(1)
  ) dut_d (
      .clk  (clk),
      .rst_n(rst_n),
      .start(d_start),
      .num  (d_num),
      .den  (d_den),
      .busy (d_busy),
      .done (d_done),
      .quo  (d_quo),
      .rem  (d_rem)
  );

  // shape E: the chip reciprocal, 57 / 40 bits, one bit a clock with the subtraction split after 20 bits
  reg         e_start = 1'b0;
  reg  [56:0] e_num = '0;
  reg  [39:0] e_den = '0;
  wire        e_busy;
  wire        e_done;
  wire [56:0] e_quo;
  wire [39:0] e_rem;

  rbx_divu #(
      .NUM_W(57),
      .DEN_W(40),
      .BITS_PER_CLK(1),
      .SPLIT_W(20)
  ) dut_e (
      .clk  (clk),
      .rst_n(rst_n),
      .start(e_start),
      .num  (e_num),
      .den  (e_den),
      .busy (e_busy),
      .done (e_done),
      .quo  (e_quo),
      .rem  (e_rem)
  );

  // shape F: a narrow split, 17 / 9 bits with the subtraction split after 2 bits
  reg         f_start = 1'b0;
  reg  [16:0] f_num = '0;
  reg  [ 8:0] f_den = '0;
  wire        f_busy;
  wire        f_done;
  wire [16:0] f_quo;
  wire [ 8:0] f_rem;

  rbx_divu #(
      .NUM_W(17),
      .DEN_W(9),
      .BITS_PER_CLK(1),
      .SPLIT_W(2)
  ) dut_f (
      .clk  (clk),
      .rst_n(rst_n),
      .start(f_start),
      .num  (f_num),
      .den  (f_den),
      .busy (f_busy),
      .done (f_done),
      .quo  (f_quo),
      .rem  (f_rem)
  );

  integer errors = 0;
  integer trial;
  integer wait_clocks;
  reg [63:0] num64;
  reg [63:0] den64;
  reg [63:0] quo64;
  reg [63:0] rem64;

  task automatic fail(input [8*40-1:0] what);
    begin
      $display("TEST FAILED: divu_random: %0s", what);
      $fatal(1, "divu");
    end
  endtask

  // zero divisor gives all-ones quotient and the low numerator bits as remainder
  function automatic [63:0] ref_quo(input [63:0] n, input [63:0] d, input integer nw);
    ref_quo = (d == 0) ? ((64'd1 << nw) - 1) : n / d;
  endfunction
  function automatic [63:0] ref_rem(input [63:0] n, input [63:0] d, input integer dw);
    ref_rem = (d == 0) ? (n & ((64'd1 << dw) - 1)) : n % d;
  endfunction

  initial begin
    repeat (3) @(posedge clk) #1;
    rst_n <= 1'b1;
    @(posedge clk) #1;

    for (trial = 0; trial < TRIALS; trial = trial + 1) begin
      // shape A
      num64 = {$urandom, $urandom} & ((64'd1 << 51) - 1);
      if (trial % 7 == 0) num64 = num64 >> ($urandom % 51);
      den64 = (trial == 3) ? 0 : ($urandom % 4096);
      if (trial % 5 == 0) den64 = 1 + ($urandom % 16);
      a_num   <= num64[50:0];
      a_den   <= den64[11:0];
      a_start <= 1'b1;
      @(posedge clk) #1;
      a_start <= 1'b0;
      wait_clocks = 0;
      while (!a_done) begin
        @(posedge clk) #1;
        wait_clocks = wait_clocks + 1;
      end
      if (wait_clocks != 13) fail("shape A done timing");
      quo64 = ref_quo(num64, den64, 51);
      rem64 = ref_rem(num64, den64, 12);
      if (a_quo !== quo64[50:0] || a_rem !== rem64[11:0]) begin
        $display("A: %0d / %0d gave %0d r %0d, want %0d r %0d", num64, den64, a_quo, a_rem, quo64,
                 rem64);
        fail("shape A result");
      end

      // shape B
      num64 = {32'd0, $urandom};
      den64 = (trial == 4) ? 0 : {48'd0, 16'($urandom)};
      b_num   <= num64[31:0];
      b_den   <= den64[15:0];
      b_start <= 1'b1;
      @(posedge clk) #1;
      b_start <= 1'b0;
      wait_clocks = 0;
      while (!b_done) begin
        @(posedge clk) #1;
        wait_clocks = wait_clocks + 1;
      end
      if (wait_clocks != 32) fail("shape B done timing");
      quo64 = ref_quo(num64, den64, 32);
      rem64 = ref_rem(num64, den64, 16);
      if (b_quo !== quo64[31:0] || b_rem !== rem64[15:0]) begin
        $display("B: %0d / %0d gave %0d r %0d, want %0d r %0d", num64, den64, b_quo, b_rem, quo64,
                 rem64);
        fail("shape B result");
      end

      // shape C, with a restart one clock in on some trials
      num64 = {47'd0, 17'($urandom)};
      den64 = (trial == 5) ? 0 : {55'd0, 9'($urandom)};
      c_num   <= (trial % 3 == 0) ? ~num64[16:0] : num64[16:0];
      c_den   <= den64[8:0];
      c_start <= 1'b1;
      @(posedge clk) #1;
      if (trial % 3 == 0) begin
        c_num <= num64[16:0];
        @(posedge clk) #1;
      end
      c_start <= 1'b0;
      wait_clocks = 0;
      while (!c_done) begin
        @(posedge clk) #1;
        wait_clocks = wait_clocks + 1;
      end
      if (wait_clocks != 6) fail("shape C done timing");
      if (c_busy) fail("shape C busy with done");
      quo64 = ref_quo(num64, den64, 17);
      rem64 = ref_rem(num64, den64, 9);
      if (c_quo !== quo64[16:0] || c_rem !== rem64[8:0]) begin
        $display("C: %0d / %0d gave %0d r %0d, want %0d r %0d", num64, den64, c_quo, c_rem, quo64,
                 rem64);
        fail("shape C result");
      end

      // shape D, with a restart on other operands one clock in on some trials
      num64 = {$urandom, $urandom} & ((64'd1 << 51) - 1);
      if (trial % 7 == 0) num64 = num64 >> ($urandom % 51);
      den64 = (trial == 6) ? 0 : ($urandom % 4096);
      if (trial % 5 == 0) den64 = 1 + ($urandom % 16);
      if (trial % 11 == 0) den64 = 4095 - ($urandom % 4);
      d_num   <= (trial % 3 == 0) ? ~num64[51:0] : num64[51:0];
      d_den   <= (trial % 3 == 0) ? ~den64[11:0] : den64[11:0];
      d_start <= 1'b1;
      @(posedge clk) #1;
      if (trial % 3 == 0) begin
        d_num <= num64[51:0];
        d_den <= den64[11:0];
        @(posedge clk) #1;
      end
      d_start <= 1'b0;
      wait_clocks = 0;
      while (!d_done) begin
        @(posedge clk) #1;
        wait_clocks = wait_clocks + 1;
      end
      if (wait_clocks != 18) fail("shape D done timing");
      quo64 = ref_quo(num64, den64, 52);
      rem64 = ref_rem(num64, den64, 12);
      if (d_quo !== quo64[51:0] || d_rem !== rem64[11:0]) begin
        $display("D: %0d / %0d gave %0d r %0d, want %0d r %0d", num64, den64, d_quo, d_rem, quo64,
                 rem64);
        fail("shape D result");
      end

      // shape E, the reciprocal's numerator 2^56 on every fourth trial
      num64 = {$urandom, $urandom} & ((64'd1 << 57) - 1);
      if (trial % 4 == 0) num64 = 64'd1 << 56;
      else if (trial % 7 == 0) num64 = num64 >> ($urandom % 57);
      den64 = {$urandom, $urandom} & ((64'd1 << 40) - 1);
      if (trial % 3 == 0) den64 = den64 >> ($urandom % 40);
      if (trial == 7) den64 = 0;
      if (trial % 13 == 0) den64 = (64'd1 << 40) - 1 - ($urandom % 4);
      e_num   <= num64[56:0];
      e_den   <= den64[39:0];
      e_start <= 1'b1;
      @(posedge clk) #1;
      e_start <= 1'b0;
      wait_clocks = 0;
      while (!e_done) begin
        @(posedge clk) #1;
        wait_clocks = wait_clocks + 1;
      end
      if (wait_clocks != 58) fail("shape E done timing");
      quo64 = ref_quo(num64, den64, 57);
      rem64 = ref_rem(num64, den64, 40);
      if (e_quo !== quo64[56:0] || e_rem !== rem64[39:0]) begin
        $display("E: %0d / %0d gave %0d r %0d, want %0d r %0d", num64, den64, e_quo, e_rem, quo64,
                 rem64);
        fail("shape E result");
      end

      // shape F, with a restart on other operands one or two clocks in on some trials
      num64 = {47'd0, 17'($urandom)};
      den64 = (trial == 8) ? 0 : {55'd0, 9'($urandom)};
      if (trial % 5 == 0) den64 = 1 + ($urandom % 8);
      f_num   <= (trial % 3 == 0) ? ~num64[16:0] : num64[16:0];
      f_den   <= (trial % 3 == 0) ? ~den64[8:0] : den64[8:0];
      f_start <= 1'b1;
      @(posedge clk) #1;
      if (trial % 3 == 0) begin
        f_start <= 1'b0;
        repeat (trial % 2) @(posedge clk) #1;
        f_num   <= num64[16:0];
        f_den   <= den64[8:0];
        f_start <= 1'b1;
        @(posedge clk) #1;
      end
      f_start <= 1'b0;
      wait_clocks = 0;
      while (!f_done) begin
        @(posedge clk) #1;
        wait_clocks = wait_clocks + 1;
      end
      if (wait_clocks != 18) fail("shape F done timing");
      if (f_busy) fail("shape F busy with done");
      quo64 = ref_quo(num64, den64, 17);
      rem64 = ref_rem(num64, den64, 9);
      if (f_quo !== quo64[16:0] || f_rem !== rem64[8:0]) begin
        $display("F: %0d / %0d gave %0d r %0d, want %0d r %0d", num64, den64, f_quo, f_rem, quo64,
                 rem64);
        fail("shape F result");
      end
    end

    $display("divu: %0d trials of each shape in %0d clocks", TRIALS, cycles);
    $display("TEST PASSED: divu_random");
    $finish;
  end

endmodule
