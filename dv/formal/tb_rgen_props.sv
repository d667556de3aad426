// Chip regeneration properties in simulation: the proof's harness with random code rates, code
// lock, phase loads, enables and commits
`timescale 1ns / 100fs

module tb_rgen_props;

  localparam integer CLOCKS = 300000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic gen_en = 1'b0;
  logic [39:0] gen_freq = '0;
  logic gen_composite = 1'b0;
  logic [2:0] gen_rclk_sel = '0;
  logic [41:0] gen_len = '0;
  logic [47:0] gen_weight = '0;
  logic [383:0] gen_seq = '0;
  logic gen_load_req = 1'b0;
  logic gen_load_cancel = 1'b0;
  logic [35:0] gen_load_phase = '0;
  logic code_lock = 1'b0;
  logic [63:0] cfg_shadow = '0;
  logic [63:0] cfg_committed = '0;
  logic cfg_reload = 1'b0;
  logic cfg_pending = 1'b0;

  always #7.8125 clk = ~clk;

  fv_rgen u_fv (
      .clk            (clk),
      .rst_n          (rst_n),
      .gen_en         (gen_en),
      .gen_freq       (gen_freq),
      .gen_composite  (gen_composite),
      .gen_rclk_sel   (gen_rclk_sel),
      .gen_len        (gen_len),
      .gen_weight     (gen_weight),
      .gen_seq        (gen_seq),
      .gen_load_req   (gen_load_req),
      .gen_load_cancel(gen_load_cancel),
      .gen_load_phase (gen_load_phase),
      .code_lock      (code_lock),
      .cfg_shadow     (cfg_shadow),
      .cfg_committed  (cfg_committed),
      .cfg_reload     (cfg_reload),
      .cfg_pending    (cfg_pending)
  );

  wire cfg_ack = u_fv.cfg_ack;
  wire rng_enable = u_fv.rng_enable;
  wire chip_end = u_fv.chip_end;

  // code rates from 100 kchip/s to 32 Mchip/s, and the odd wrap-heavy word
  function automatic logic [39:0] random_freq();
    case ($urandom_range(
        0, 3
    ))
      0: return 40'h00_0666_6666;
      1: return 40'h80_0000_0000;
      2: return {$urandom_range(0, 255), $urandom};
      default: return {8'($urandom_range(0, 15)), $urandom};
    endcase
  endfunction

  int locked_ends = 0;
  int commits = 0;
  int resets = 0;

  initial begin
    for (int k = 0; k < 12; k++) gen_seq[32*k+:32] = $urandom;
    gen_len = {6{7'd31}};
    gen_weight = {6{8'd17}};
    repeat (4) @(posedge clk);
    for (int n = 0; n < CLOCKS; n++) begin
      @(negedge clk);
      cfg_reload = 1'b0;
      if (!rst_n && $urandom_range(0, 3) == 0) begin
        rst_n = 1'b1;
        @(negedge clk);
        cfg_reload = 1'b1;
      end else if (rst_n && $urandom_range(0, 59999) == 0) begin
        rst_n = 1'b0;
        resets++;
      end

      if ($urandom_range(0, 4999) == 0) gen_en = !gen_en || ($urandom_range(0, 3) != 0);
      if ($urandom_range(0, 2999) == 0) gen_freq = random_freq();
      if ($urandom_range(0, 9999) == 0) gen_composite = !gen_composite;
      gen_load_req = ($urandom_range(0, 4999) == 0);
      gen_load_cancel = ($urandom_range(0, 19999) == 0);
      gen_load_phase = {$urandom, 4'($urandom)};
      // lock comes and goes, and only while the code NCO runs
      if ($urandom_range(0, 1999) == 0) code_lock = !code_lock;
      if (!gen_en) code_lock = 1'b0;

      if (cfg_ack) begin
        cfg_committed = cfg_shadow;
        cfg_pending   = 1'b0;
        commits++;
      end else if (!cfg_pending && $urandom_range(0, 3999) == 0) begin
        cfg_shadow[0] = ($urandom_range(0, 4) != 0);
        cfg_pending   = 1'b1;
      end

      if (rng_enable && chip_end) locked_ends++;
    end
    if (locked_ends < 5000 || commits < 20 || resets < 2) begin
      $display(
          "TEST FAILED: rgen_props: too little activity (%0d chip ends in lock, %0d commits, %0d resets)",
          locked_ends, commits, resets);
      $fatal(1);
    end
    $display("rgen_props: %0d chip ends in lock, %0d commits, %0d resets", locked_ends, commits,
             resets);
    $display("TEST PASSED: rgen_props");
    $finish;
  end

endmodule
