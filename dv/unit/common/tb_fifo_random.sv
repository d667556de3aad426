// rbx_fifo against a queue model under random push and pop
module tb_fifo_random;

  localparam integer DEPTH = 16;
  localparam integer WIDTH = 8;
  localparam integer CLOCKS = 20000;
  localparam integer WATCHDOG = CLOCKS + 100;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #5 clk = ~clk;

  integer cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) begin
      $display("TEST FAILED: fifo_random: watchdog after %0d clocks", WATCHDOG);
      $fatal(1, "watchdog");
    end
  end

  reg              in_valid = 1'b0;
  reg  [WIDTH-1:0] in_data = '0;
  reg              out_ready = 1'b0;
  wire             in_ready;
  wire             out_valid;
  wire [WIDTH-1:0] out_data;
  wire [      4:0] count;
  wire             full;
  wire             empty;

  rbx_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_data(in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data(out_data),
      .count(count),
      .full(full),
      .empty(empty)
  );

  // the proof's properties, with one tracked push per seed
  reg [7:0] track_index = 8'd0;

  rbx_fifo_props #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_props (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .in_ready   (in_ready),
      .in_data    (in_data),
      .out_valid  (out_valid),
      .out_ready  (out_ready),
      .out_data   (out_data),
      .count      (count),
      .full       (full),
      .empty      (empty),
      .track_index(track_index)
  );

  reg [WIDTH-1:0] model[$];
  integer n;
  integer fill_bias;
  integer pushes = 0;
  integer pops = 0;
  integer full_seen = 0;

  task automatic fail(input [8*48-1:0] what);
    begin
      $display("TEST FAILED: fifo_random: %0s at clock %0d", what, n);
      $fatal(1, "fifo");
    end
  endtask

  initial begin
    track_index = 8'($urandom_range(0, 200));
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk) #1;
    for (n = 0; n < CLOCKS; n = n + 1) begin
      // phases that fill, drain and balance
      fill_bias = ((n / 2000) % 3 == 0) ? 80 : ((n / 2000) % 3 == 1) ? 20 : 50;
      in_valid  = ($urandom % 100) < fill_bias;
      out_ready = ($urandom % 100) >= fill_bias;
      in_data   = WIDTH'($urandom);
      #1;

      // flags against the model before the edge
      if (count !== model.size()) fail("count");
      if (full !== (model.size() == DEPTH)) fail("full");
      if (empty !== (model.size() == 0)) fail("empty");
      if (out_valid !== (model.size() != 0)) fail("out_valid");
      if (in_ready !== (model.size() < DEPTH || out_ready)) fail("in_ready");
      if (out_valid && out_data !== model[0]) fail("data");
      if (full) full_seen = full_seen + 1;

      if (out_valid && out_ready) begin
        void'(model.pop_front());
        pops = pops + 1;
      end
      if (in_valid && in_ready) begin
        model.push_back(in_data);
        pushes = pushes + 1;
      end
      @(posedge clk) #1;
    end
    if (full_seen == 0) fail("never full");
    $display("fifo: %0d pushes, %0d pops, full on %0d clocks", pushes, pops, full_seen);
    $display("TEST PASSED: fifo_random");
    $finish;
  end

endmodule
