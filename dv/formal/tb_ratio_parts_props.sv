// Reduced-width divider and multiplier properties in simulation: random operands, starts and resets
`timescale 1ns / 100fs

module tb_ratio_parts_props;

  localparam integer CLOCKS = 200000;

  logic               clk = 1'b0;
  logic               rst_n = 1'b0;
  logic               div_start = 1'b0;
  logic        [10:0] div_num = '0;
  logic        [ 3:0] div_den = '0;
  logic               mul_valid = 1'b0;
  logic signed [ 7:0] mul_a = '0;
  logic signed [ 4:0] mul_b = '0;

  always #7.8125 clk = ~clk;

  fv_divu u_divu (
      .clk  (clk),
      .rst_n(rst_n),
      .start(div_start),
      .num  (div_num),
      .den  (div_den)
  );

  fv_divu #(
      .BITS_PER_CLK(1),
      .PARALLEL    (0),
      .SPLIT_W     (2)
  ) u_divu_split (
      .clk  (clk),
      .rst_n(rst_n),
      .start(div_start),
      .num  (div_num),
      .den  (div_den)
  );

  fv_mul u_mul (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(mul_valid),
      .a       (mul_a),
      .b       (mul_b)
  );

  int divisions = 0;
  int split_divisions = 0;
  int resets = 0;

  initial begin
    repeat (4) @(posedge clk);
    for (int n = 0; n < CLOCKS; n++) begin
      @(negedge clk);
      if (!rst_n && $urandom_range(0, 3) == 0) begin
        rst_n = 1'b1;
      end else if (rst_n && $urandom_range(0, 19999) == 0) begin
        rst_n = 1'b0;
        resets++;
      end
      div_start = ($urandom_range(0, 4) == 0);
      div_num = 11'($urandom);
      div_den = 4'($urandom);
      mul_valid = ($urandom_range(0, 1) == 0);
      mul_a = 8'($urandom);
      mul_b = 5'($urandom);
      if (u_divu.done) divisions++;
      if (u_divu_split.done) split_divisions++;
    end
    if (divisions < 5000 || split_divisions < 1000 || resets < 3) begin
      $display(
          "TEST FAILED: ratio_parts_props: too little activity (%0d and %0d divisions, %0d resets)",
          divisions, split_divisions, resets);
      $fatal(1);
    end
    $display("ratio_parts_props: %0d divisions, %0d split, %0d resets", divisions, split_divisions,
             resets);
    $display("TEST PASSED: ratio_parts_props");
    $finish;
  end

endmodule
