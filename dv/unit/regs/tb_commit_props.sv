// Commit path and live-output properties in simulation: random resets, holds, writes and commits
`timescale 1ns / 100fs

module tb_commit_props;

  localparam integer CLOCKS = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic presetn = 1'b0;
  logic wr_en = 1'b0;
  logic [4:0] wr_index = '0;
  logic [31:0] wr_data = '0;
  logic commit_set = 1'b0;
  logic boundary = 1'b0;
  logic idle = 1'b0;
  logic defer = 1'b0;
  logic [1:0] chan_hold = 2'b00;

  always #7.8125 clk = ~clk;

  // the proof's harness, with its checker in concurrent form
  fv_commit u_fv (
      .clk       (clk),
      .rst_n     (rst_n),
      .presetn   (presetn),
      .wr_en     (wr_en),
      .wr_index  (wr_index),
      .wr_data   (wr_data),
      .commit_set(commit_set),
      .boundary  (boundary),
      .idle      (idle),
      .defer     (defer),
      .chan_hold (chan_hold)
  );

  wire cfg_pending = u_fv.cfg_pending;
  wire cfg_ack = u_fv.cfg_ack;

  // stimulus, with writes held off while pending as the register file does
  int acks = 0;
  int core_resets = 0;
  int apb_resets = 0;

  initial begin
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    presetn <= 1'b1;
    for (int n = 0; n < CLOCKS; n++) begin
      @(negedge clk);
      wr_en = ($urandom_range(0, 3) == 0) && !cfg_pending;
      // the harness group has two words
      wr_index = 5'($urandom_range(0, 1));
      wr_data = $urandom;
      commit_set = ($urandom_range(0, 7) == 0);
      boundary = ($urandom_range(0, 15) == 0);
      idle = ($urandom_range(0, 31) == 0);
      defer = ($urandom_range(0, 7) == 0);
      if ($urandom_range(0, 31) == 0) chan_hold = 2'($urandom);
      if ($urandom_range(0, 2999) == 0) begin
        rst_n = 1'b0;
        core_resets++;
      end else if ($urandom_range(0, 2999) == 0) begin
        presetn = 1'b0;
        apb_resets++;
      end else if ($urandom_range(0, 19) == 0) begin
        rst_n = 1'b1;
        presetn = 1'b1;
      end
      if (cfg_ack) acks++;
    end
    if (acks < 1000 || core_resets < 10 || apb_resets < 10) begin
      $display("TEST FAILED: commit_props: too little activity (%0d acks, %0d core and %0d APB resets)",
               acks, core_resets, apb_resets);
      $fatal(1);
    end
    $display("commit_props: %0d acks, %0d core resets, %0d APB resets", acks, core_resets, apb_resets);
    $display("TEST PASSED: commit_props");
    $finish;
  end

endmodule
