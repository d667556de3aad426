// SFDR of coherent tones through rbx_sincos, at 16 bits and after 14-bit DAC quantization
module tb_sincos_sfdr;

  `include "rbx_defs.vh"

  localparam integer PHASE_W = RBX_TRIG_PHASE_W;
  localparam integer OUT_W = RBX_TRIG_W;
  localparam integer LOG_N = 16;
  localparam integer N = 1 << LOG_N;
  localparam integer TONES = 2;
  localparam integer WATCHDOG = TONES * (N + 100) + 100;
  localparam real MIN_SFDR_16 = 90.0;
  localparam real MIN_SFDR_14 = 80.0;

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
      $display("TEST FAILED: sincos_sfdr: watchdog after %0d clocks", WATCHDOG);
      $fatal(1, "watchdog");
    end
  end

  `include "rbx_sfdr.svh"

  // 14-bit full-scale DAC word, rounded half to even
  function automatic integer dac14(input integer value);
    integer prod, q, rest;
    begin
      prod = value * 8191;
      q = prod >>> 15;
      rest = prod - q * 32768;
      if (rest > 16384 || (rest == 16384 && ((q & 1) != 0))) q = q + 1;
      dac14 = q;
    end
  endfunction

  integer tone_bin[0:TONES-1];
  integer tone_offset[0:TONES-1];
  integer cos16[0:N-1];
  integer t, n, step;
  real s16, s14;
  real worst16 = 1000.0;
  real worst14 = 1000.0;
  real record[];
  int none[$];
  int peak_bin;
  int spur_bin;

  initial begin
    tone_bin[0] = 5003;
    tone_offset[0] = 0;
    tone_bin[1] = 20001;
    tone_offset[1] = 7;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (t = 0; t < TONES; t = t + 1) begin
      step = tone_bin[t] * (1 << (PHASE_W - LOG_N));
      for (n = 0; n < N + RBX_SINCOS_LAT - 1; n = n + 1) begin
        phase <= PHASE_W'(n * step + tone_offset[t]);
        @(posedge clk);
        #1;
        if (n >= RBX_SINCOS_LAT - 1) cos16[n-RBX_SINCOS_LAT+1] = 32'(cos_out);
      end

      record = new[N];
      for (n = 0; n < N; n = n + 1) record[n] = cos16[n];
      sfdr_measure(record, 1'b0, tone_bin[t], 0, none, s16, peak_bin, spur_bin);

      for (n = 0; n < N; n = n + 1) record[n] = dac14(cos16[n]);
      sfdr_measure(record, 1'b0, tone_bin[t], 0, none, s14, peak_bin, spur_bin);

      $display("sincos tone bin %0d of %0d, offset %0d: SFDR %f dBc at 16 bits, %f dBc at 14 bits",
               tone_bin[t], N, tone_offset[t], s16, s14);
      if (s16 < worst16) worst16 = s16;
      if (s14 < worst14) worst14 = s14;
    end

    if (worst16 < MIN_SFDR_16 || worst14 < MIN_SFDR_14) begin
      $display("TEST FAILED: sincos_sfdr: SFDR %f dBc (16 bits), %f dBc (14 bits)", worst16,
               worst14);
      $fatal(1, "sfdr");
    end
    $display("TEST PASSED: sincos_sfdr");
    $finish;
  end

endmodule
