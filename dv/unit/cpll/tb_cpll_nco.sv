// rbx_cpll_nco: request queue, apply timing and phase accumulation against a reference model

module tb_cpll_nco;

  localparam int APPLY_LATENCY = 48;
  localparam int SPACING = 64;
  localparam int HOLD_MAX = 32;
  localparam longint unsigned WATCHDOG = 200_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  string test_name = "cpll_nco_apply";

  always #8 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED: %s: watchdog after %0d clocks", test_name, cycle);
      $fatal(1, "watchdog");
    end
  end

  logic nco_req = 1'b0;
  logic [39:0] nco_req_word = '0;
  logic apply_hold = 1'b0;
  wire [39:0] cpll_phase;
  wire [39:0] cpll_freq;
  wire [39:0] cpll_freq_next;
  wire cpll_freq_new;
  wire cpll_apply;

  rbx_cpll_nco dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .nco_req       (nco_req),
      .nco_req_word  (nco_req_word),
      .apply_hold    (apply_hold),
      .cpll_phase    (cpll_phase),
      .cpll_freq     (cpll_freq),
      .cpll_freq_next(cpll_freq_next),
      .cpll_freq_new (cpll_freq_new),
      .cpll_apply    (cpll_apply)
  );

  // reference model: queue of one, issue when 64 clocks have passed and nothing is outstanding
  logic [39:0] model_queue;
  logic model_queued = 1'b0;
  logic [39:0] model_freq = '0;
  logic [39:0] model_next = '0;
  logic [39:0] model_phase = '0;
  int model_since_new = SPACING;
  int model_apply_in = -1;
  int model_late = 0;
  int held = 0;
  int forced = 0;
  logic hold_last = 1'b0;
  int errors = 0;
  int issued = 0;
  int requested = 0;
  logic model_new_q = 1'b0;

  task automatic fail(input string reason);
    $display("TEST FAILED: %s: %s", test_name, reason);
    $fatal(1, reason);
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      logic expect_new;
      logic expect_apply;
      // a due apply waits while the hold was up in the clock before, up to HOLD_MAX clocks
      expect_apply = (model_apply_in == 0) && (!hold_last || model_late >= HOLD_MAX);
      expect_new   = model_queued && model_since_new >= SPACING - 1 && model_apply_in < 0;
      if (cpll_apply !== expect_apply) fail("cpll_apply timing");
      if (cpll_freq_new !== model_new_q) fail("cpll_freq_new timing");
      if (cpll_phase !== model_phase) fail("phase accumulator");
      if (cpll_freq !== model_freq) fail("frequency word");
      if (cpll_freq_new && cpll_freq_next !== model_next) fail("cpll_freq_next");

      model_phase = model_phase + model_freq;
      if (expect_apply) begin
        if (model_late >= HOLD_MAX) forced++;
        model_freq = model_next;
        model_apply_in = -1;
        model_late = 0;
      end else if (model_apply_in == 0) begin
        model_late++;
        held++;
      end else if (model_apply_in > 0) begin
        model_apply_in--;
      end
      if (model_since_new < SPACING) model_since_new++;
      if (expect_new) begin
        model_next = model_queue;
        model_queued = 1'b0;
        model_since_new = 0;
        model_apply_in = APPLY_LATENCY;
        issued++;
      end
      model_new_q <= expect_new;
      hold_last = apply_hold;
      if (nco_req) begin
        model_queue  = nco_req_word;
        model_queued = 1'b1;
        requested++;
      end
    end
  end

  // hold the apply in bursts, now and then past the longest hold
  initial begin
    forever begin
      @(negedge clk);
      if ($urandom_range(0, 15) == 0) begin
        apply_hold = 1'b1;
        repeat ($urandom_range(0, 3) == 0 ? $urandom_range(30, 40) : $urandom_range(1, 20))
          @(negedge clk);
        apply_hold = 1'b0;
      end
    end
  end

  initial begin
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    // random request gaps, from back to back up to three updates apart
    repeat (2000) begin
      int gap;
      gap = $urandom_range(0, 3) == 0 ? $urandom_range(1, 8) : $urandom_range(40, 200);
      repeat (gap) @(posedge clk);
      nco_req <= 1'b1;
      nco_req_word <= 40'({$urandom, $urandom});
      @(posedge clk);
      nco_req <= 1'b0;
    end
    repeat (200) @(posedge clk);
    $display("%s ran %0d clocks, %0d requests, %0d words issued", test_name, cycle, requested,
             issued);
    if (issued < 500) fail("too few words issued");
    if (held < 100 || forced < 5) fail("too few held or forced applies");
    $display("%0d clocks of held applies, %0d applies forced after the longest hold", held, forced);
    $display("TEST PASSED: %s", test_name);
    $finish;
  end

endmodule
