// rbx_ram_sp in flops and on macros against an array model
module tb_ramsp_random;

  localparam integer CLOCKS = 20000;
  localparam integer WATCHDOG = CLOCKS + 100;

  reg clk = 1'b0;
  always #5 clk = ~clk;

  integer cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) begin
      $display("TEST FAILED: ramsp_random: watchdog after %0d clocks", WATCHDOG);
      $fatal(1, "watchdog");
    end
  end

  reg         ce = 1'b0;
  reg         we = 1'b0;
  reg  [ 9:0] addr = '0;
  reg  [39:0] wdata = '0;
  wire [15:0] rd_small;
  wire [31:0] rd_1024;
  wire [23:0] rd_384;
  wire [39:0] rd_2048;

  // 64 x 16 in flops, its address aliases every 64 words
  rbx_ram_sp #(
      .DEPTH(64),
      .WIDTH(16)
  ) dut_small (
      .clk(clk),
      .ce(ce),
      .we(we),
      .addr(addr[5:0]),
      .wdata(wdata[15:0]),
      .rdata(rd_small)
  );

  // 1024 x 32 on one macro
  rbx_ram_sp #(
      .DEPTH(1024),
      .WIDTH(32)
  ) dut_1024 (
      .clk(clk),
      .ce(ce),
      .we(we),
      .addr(addr),
      .wdata(wdata[31:0]),
      .rdata(rd_1024)
  );

  // 384 x 24 on a 512 x 32 macro
  rbx_ram_sp #(
      .DEPTH(384),
      .WIDTH(24)
  ) dut_384 (
      .clk(clk),
      .ce(ce),
      .we(we),
      .addr(addr[8:0]),
      .wdata(wdata[23:0]),
      .rdata(rd_384)
  );

  // 2048 x 40 on a 2048 x 64 macro, upper address bit held low
  rbx_ram_sp #(
      .DEPTH(2048),
      .WIDTH(40)
  ) dut_2048 (
      .clk(clk),
      .ce(ce),
      .we(we),
      .addr({1'b0, addr}),
      .wdata(wdata),
      .rdata(rd_2048)
  );

  reg [39:0] model[0:1023];
  reg [15:0] model_small[0:63];
  reg [15:0] expect_small;
  reg [1023:0] written;
  reg [39:0] expect_q;
  reg expect_valid;
  reg [9:0] expect_addr;
  integer n;
  integer checks = 0;

  task automatic fail(input [8*40-1:0] what);
    begin
      $display("TEST FAILED: ramsp_random: %0s at clock %0d address %0d", what, n, expect_addr);
      $fatal(1, "ram");
    end
  endtask

  // The fill runs downwards so that the last write to each aliased word is its lowest address.
  initial begin
    written = '0;
    expect_valid = 1'b0;
    repeat (2) @(posedge clk) #1;
    for (n = 0; n < CLOCKS; n = n + 1) begin
      ce = ($urandom % 8) != 0;
      we = (n < 1024) ? 1'b1 : (($urandom % 3) == 0);
      addr = (n < 1024) ? 10'(1023 - n) : 10'($urandom % 384);
      wdata = {$urandom, $urandom};
      expect_valid = 1'b0;
      if (ce) begin
        if (we) begin
          model[addr] = wdata;
          model_small[addr[5:0]] = wdata[15:0];
          written[addr] = 1'b1;
        end
        expect_q = model[addr];
        expect_small = model_small[addr[5:0]];
        expect_addr = addr;
        expect_valid = written[addr];
      end
      @(posedge clk) #1;

      // read data of the access just taken
      if (expect_valid) begin
        if (rd_small !== expect_small) fail("64x16");
        if (rd_1024 !== expect_q[31:0]) fail("1024x32");
        if (expect_addr < 384 && rd_384 !== expect_q[23:0]) fail("384x24");
        if (rd_2048 !== expect_q) fail("2048x40");
        checks = checks + 1;
      end
    end
    $display("ramsp: %0d reads checked", checks);
    $display("TEST PASSED: ramsp_random");
    $finish;
  end

endmodule
