// Sweep every phase through rbx_sincos and compare with real sin and cos
module tb_sincos_error;

  `include "rbx_defs.vh"

  localparam integer PHASE_W = RBX_TRIG_PHASE_W;
  localparam integer OUT_W = RBX_TRIG_W;
  localparam integer N_PHASE = 1 << PHASE_W;
  localparam integer WATCHDOG = N_PHASE + 1000;
  localparam real AMPLITUDE = 32767.0;
  localparam real TWO_PI = 6.283185307179586;
  // bound from doc/numerics/common.rst: rounding 0.5 LSB plus interpolation 0.12 LSB
  localparam real MAX_ERROR = 0.62;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg [PHASE_W-1:0] phase = '0;
  wire signed [OUT_W-1:0] sin_out;
  wire signed [OUT_W-1:0] cos_out;

  rbx_sincos #(
      .PHASE_W(PHASE_W),
      .OUT_W  (OUT_W)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .phase(phase),
      .sin  (sin_out),
      .cos  (cos_out)
  );

  always #5 clk = ~clk;

  integer cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) begin
      $display("TEST FAILED: sincos_error: watchdog after %0d clocks", WATCHDOG);
      $fatal(1, "watchdog");
    end
  end

  integer i;
  integer checked = 0;
  real angle;
  real err_sin;
  real err_cos;
  real worst = 0.0;
  real sum_sq = 0.0;

  initial begin
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    for (i = 0; i < N_PHASE + RBX_SINCOS_LAT; i = i + 1) begin
      phase <= i[PHASE_W-1:0];
      @(posedge clk);
      #1;
      // the output after this edge belongs to the phase driven RBX_SINCOS_LAT - 1 loops ago
      if (i >= RBX_SINCOS_LAT - 1 && i < N_PHASE + RBX_SINCOS_LAT - 1) begin
        angle   = TWO_PI * ($itor(i - RBX_SINCOS_LAT + 1) + 0.5) / $itor(N_PHASE);
        err_sin = $itor(sin_out) - AMPLITUDE * $sin(angle);
        err_cos = $itor(cos_out) - AMPLITUDE * $cos(angle);
        if (err_sin < 0.0) err_sin = -err_sin;
        if (err_cos < 0.0) err_cos = -err_cos;
        if (err_sin > worst) worst = err_sin;
        if (err_cos > worst) worst = err_cos;
        sum_sq  = sum_sq + err_sin * err_sin + err_cos * err_cos;
        checked = checked + 1;
        if (err_sin > MAX_ERROR || err_cos > MAX_ERROR) begin
          $display("TEST FAILED: sincos_error: phase %0d sin %0d cos %0d error %f/%f LSB",
                   i - RBX_SINCOS_LAT + 1, sin_out, cos_out, err_sin, err_cos);
          $fatal(1, "error bound");
        end
      end
    end
    $display("sincos: %0d phases, max error %f LSB, rms %f LSB", checked, worst,
             $sqrt(sum_sq / (2.0 * checked)));
    $display("TEST PASSED: sincos_error");
    $finish;
  end

endmodule
