// Unit testbench of the acquisition peak finder against a direct search of the bin stream
`timescale 1ns / 1ps
module tb_acq_peak;

  localparam real HALF_PERIOD = 7.8125;
  localparam int BINS = 825;
  localparam int EDGE_BIN = 412;
  localparam int SEARCH_BIN = 410;
  localparam int NOISE_BINS = 820;
  localparam int ROUNDS = 40;
  localparam int WATCHDOG = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #(HALF_PERIOD) clk = ~clk;

  logic clear = 1'b0;
  logic bin_valid = 1'b0;
  logic [9:0] bin_index = '0;
  logic [31:0] bin_power = '0;
  logic stream_end = 1'b0;
  logic [15:0] threshold = '0;
  wire decide_done;
  wire found;
  wire [9:0] peak_bin;
  wire [31:0] peak_power;
  wire [41:0] noise_total;

  rbx_acq_peak dut (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .bin_valid(bin_valid),
      .bin_index(bin_index),
      .bin_power(bin_power),
      .stream_end(stream_end),
      .threshold(threshold),
      .decide_done(decide_done),
      .found(found),
      .peak_bin(peak_bin),
      .peak_power(peak_power),
      .noise_total(noise_total)
  );

  int cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED: acq_peak: watchdog after %0d clocks", WATCHDOG);
      $fatal(1, "watchdog");
    end
  end

  int failures = 0;
  string fail_reason = "";
  longint power[BINS];

  task automatic note_failure(string reason);
    failures++;
    if (fail_reason == "") fail_reason = reason;
    $display("  mismatch: %s", reason);
  endtask

  // one stream at the engine's pace (a bin every second clock), then the decision
  task automatic run_round(int round, logic [15:0] thresh_word);
    int expect_index = 0;
    longint expect_peak = -1;
    longint total = 0;
    longint neigh = 0;
    longint noise;
    bit expect_found;

    for (int m = 0; m < BINS; m++) total += power[m];
    for (int m = 2; m < BINS - 2; m++) begin
      if (power[m] > expect_peak) begin
        expect_peak  = power[m];
        expect_index = m;
      end
    end
    for (int m = expect_index - 2; m <= expect_index + 2; m++) neigh += power[m];
    noise = total - neigh;
    expect_found = (expect_peak * NOISE_BINS * 256) > (noise * thresh_word);

    @(negedge clk);
    clear = 1'b1;
    threshold = thresh_word;
    @(negedge clk);
    clear = 1'b0;
    // a clear empties the best candidate until the stream brings one
    if (peak_bin != 10'd0 || peak_power != 32'd0)
      note_failure($sformatf(
          "round %0d: peak bin %0d and peak %0d after the clear, expected zero", round, $signed(peak_bin), peak_power
      ));
    for (int m = 0; m < BINS; m++) begin
      @(negedge clk);
      bin_valid  = 1'b1;
      bin_index  = 10'(m - EDGE_BIN);
      bin_power  = 32'(power[m]);
      stream_end = (m == BINS - 1);
      @(negedge clk);
      bin_valid  = 1'b0;
      stream_end = 1'b0;
    end
    while (!decide_done) @(negedge clk);

    if ($signed(peak_bin) != expect_index - EDGE_BIN)
      note_failure(
          $sformatf(
          "round %0d: peak bin %0d, expected %0d", round, $signed(peak_bin), expect_index - EDGE_BIN
          ));
    if (peak_power != 32'(expect_peak))
      note_failure($sformatf("round %0d: peak %0d, expected %0d", round, peak_power, expect_peak));
    if (noise_total != 42'(noise))
      note_failure($sformatf("round %0d: noise total %0d, expected %0d", round, noise_total, noise
                   ));
    if (found != expect_found)
      note_failure($sformatf("round %0d: found %0d, expected %0d", round, found, expect_found));
  endtask

  task automatic fill_noise(int limit);
    for (int m = 0; m < BINS; m++) power[m] = longint'($urandom_range(limit));
  endtask

  // threshold word that puts the decision exactly on the boundary, when one exists
  function automatic logic [15:0] boundary_threshold();
    longint total = 0;
    longint peak = -1;
    int index = 0;
    longint neigh = 0;
    for (int m = 0; m < BINS; m++) total += power[m];
    for (int m = 2; m < BINS - 2; m++) begin
      if (power[m] > peak) begin
        peak  = power[m];
        index = m;
      end
    end
    for (int m = index - 2; m <= index + 2; m++) neigh += power[m];
    return 16'((peak * NOISE_BINS * 256) / (total - neigh));
  endfunction

  initial begin
    int seed_value;
    logic [15:0] word;
    if (!$value$plusargs("seed=%d", seed_value)) seed_value = 1;
    void'($urandom(seed_value));

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // planted peaks at the edges of the searched band and beyond it
    fill_noise(1000);
    power[2] = 50000;
    run_round(0, 16'h0C00);
    fill_noise(1000);
    power[BINS-3] = 50000;
    run_round(1, 16'h0C00);
    fill_noise(1000);
    power[0] = 90000;
    power[BINS-1] = 90000;
    power[1] = 80000;
    power[300] = 40000;
    run_round(2, 16'h0C00);

    // equal peaks: the lower bin wins
    fill_noise(1000);
    power[100] = 7777;
    power[500] = 7777;
    run_round(3, 16'h0400);

    // full-scale words, 16 blocks of the largest bin power
    for (int m = 0; m < BINS; m++) power[m] = 64'd2147483647 - longint'($urandom_range(1000));
    power[412] = 64'd4294967295;
    run_round(4, 16'hFFFF);
    run_round(5, 16'h0000);

    // random rounds with the threshold on and beside the decision boundary
    for (int round = 6; round < ROUNDS; round++) begin
      fill_noise(round % 2 ? 3000 : 200000);
      power[3+$urandom_range(BINS-7)] = longint'($urandom_range(3_000_000));
      word = boundary_threshold();
      case (round % 3)
        0: run_round(round, word);
        1: run_round(round, word + 16'd1);
        default: run_round(round, 16'($urandom));
      endcase
    end

    $display("  length: %0d clocks", cycle);
    if (failures == 0) begin
      $display("TEST PASSED: acq_peak");
      $finish;
    end else begin
      $display("TEST FAILED: acq_peak: %s", fail_reason);
      $fatal(1, "acq_peak failed");
    end
  end

endmodule
