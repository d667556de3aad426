// Turnaround properties in simulation: the proof's harness with the real ratio unit, random words,
// commits of M, N and the mode at any clock, and resets
`timescale 1ns / 100fs

module tb_xnco_props;

  `include "rbx_xnco_regs.vh"

  localparam integer CLOCKS = 300000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic nco_req = 1'b0;
  logic [39:0] nco_req_word = '0;
  logic [159:0] cfg_shadow = RBX_XNCO_CFG_RESET;
  logic [159:0] cfg_committed = RBX_XNCO_CFG_RESET;
  logic cfg_reload = 1'b0;
  logic cfg_pending = 1'b0;

  always #7.8125 clk = ~clk;

  fv_xnco u_fv (
      .clk          (clk),
      .rst_n        (rst_n),
      .nco_req      (nco_req),
      .nco_req_word (nco_req_word),
      .cfg_shadow   (cfg_shadow),
      .cfg_committed(cfg_committed),
      .cfg_reload   (cfg_reload),
      .cfg_pending  (cfg_pending)
  );

  wire cfg_ack = u_fv.cfg_ack;
  wire xnco_exact = u_fv.xnco_exact;
  wire cpll_apply = u_fv.cpll_apply;

  function automatic logic [39:0] random_word();
    case ($urandom_range(
        0, 7
    ))
      0: return 40'h7f_ffff_ffff;
      1: return 40'h80_0000_0000;
      2: return 40'd0;
      3: return {40{1'b1}};
      4: return 40'($signed($urandom_range(0, 2000000)) - 1000000);
      default: return {$urandom, $urandom};
    endcase
  endfunction

  function automatic logic [31:0] random_ratio();
    case ($urandom_range(
        0, 5
    ))
      0: return 32'd0;
      1: return 32'd1;
      2: return 32'd4095;
      3: return RBX_XNCO_M_RESET;
      4: return RBX_XNCO_N_RESET;
      default: return 32'($urandom_range(1, 4095));
    endcase
  endfunction

  int exact_applies = 0;
  int exact_clocks = 0;
  int commits = 0;
  int resets = 0;

  initial begin
    repeat (4) @(posedge clk);
    for (int n = 0; n < CLOCKS; n++) begin
      @(negedge clk);
      cfg_reload = 1'b0;
      // reset release takes the committed words, as the reset control does
      if (!rst_n && $urandom_range(0, 3) == 0) begin
        rst_n = 1'b1;
        @(negedge clk);
        cfg_reload = 1'b1;
      // random resets, and one every 100,000 clocks so that no seed goes without
      end else if (rst_n && ($urandom_range(0, 59999) == 0 || n % 100000 == 99999)) begin
        rst_n = 1'b0;
        resets++;
      end

      nco_req = ($urandom_range(0, 99) == 0);
      nco_req_word = random_word();

      if (cfg_ack) begin
        cfg_committed = cfg_shadow;
        cfg_pending   = 1'b0;
        commits++;
      end else if (!cfg_pending && $urandom_range(0, 399) == 0) begin
        cfg_shadow[32*RBX_XNCO_W_CTRL+:32] = ($urandom_range(0, 3) == 0) ? 32'd1 : 32'd3;
        if ($urandom_range(0, 1) == 0) begin
          cfg_shadow[32*RBX_XNCO_W_M+:32] = random_ratio();
          cfg_shadow[32*RBX_XNCO_W_N+:32] = random_ratio();
        end
        cfg_shadow[32*RBX_XNCO_W_FREQ_LO+:32] = $urandom;
        cfg_shadow[32*RBX_XNCO_W_FREQ_HI+:32] = 32'($urandom_range(0, 255));
        cfg_pending = 1'b1;
      end

      if (xnco_exact) exact_clocks++;
      if (xnco_exact && cpll_apply) exact_applies++;
    end
    if (exact_applies < 500 || commits < 300 || resets < 2) begin
      $display(
          "TEST FAILED: xnco_props: too little activity (%0d exact applies, %0d commits, %0d resets)",
          exact_applies, commits, resets);
      $fatal(1);
    end
    $display("xnco_props: %0d exact clocks, %0d exact applies, %0d commits, %0d resets",
             exact_clocks, exact_applies, commits, resets);
    $display("TEST PASSED: xnco_props");
    $finish;
  end

endmodule
