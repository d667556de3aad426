// SFDR of coherent tones through rbx_sincos, at 16 bits and after 14-bit DAC quantization
module tb_sincos_sfdr;

  `include "rbx_defs.vh"

  localparam integer PHASE_W = RBX_TRIG_PHASE_W;
  localparam integer OUT_W = RBX_TRIG_W;
  localparam integer LOG_N = 16;
  localparam integer N = 1 << LOG_N;
  localparam integer TONES = 2;
  localparam integer WATCHDOG = TONES * (N + 100) + 100;
  localparam real TWO_PI = 6.283185307179586;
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

  real re[0:N-1];
  real im[0:N-1];

  // in-place radix-2 FFT of re + j im
  task automatic fft;
    integer s, m, half, k, j, b, r;
    real wr, wi, tr, ti, ang, t;
    begin
      for (j = 0; j < N; j = j + 1) begin
        r = 0;
        for (b = 0; b < LOG_N; b = b + 1) r = r | (((j >> b) & 1) << (LOG_N - 1 - b));
        if (r > j) begin
          t = re[j];
          re[j] = re[r];
          re[r] = t;
          t = im[j];
          im[j] = im[r];
          im[r] = t;
        end
      end
      for (s = 1; s <= LOG_N; s = s + 1) begin
        m = 1 << s;
        half = m >> 1;
        for (j = 0; j < half; j = j + 1) begin
          ang = -TWO_PI * j / m;
          wr  = $cos(ang);
          wi  = $sin(ang);
          for (k = j; k < N; k = k + m) begin
            tr = wr * re[k+half] - wi * im[k+half];
            ti = wr * im[k+half] + wi * re[k+half];
            re[k+half] = re[k] - tr;
            im[k+half] = im[k] - ti;
            re[k] = re[k] + tr;
            im[k] = im[k] + ti;
          end
        end
      end
    end
  endtask

  // carrier over the largest other bin of a real record, in dB
  function automatic real sfdr(input integer carrier_bin);
    integer k;
    real p, carrier, spur;
    begin
      carrier = re[carrier_bin] * re[carrier_bin] + im[carrier_bin] * im[carrier_bin];
      spur = 1.0e-30;
      for (k = 0; k <= N / 2; k = k + 1) begin
        p = re[k] * re[k] + im[k] * im[k];
        if (k != carrier_bin && p > spur) spur = p;
      end
      sfdr = 10.0 * $log10(carrier / spur);
    end
  endfunction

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

      for (n = 0; n < N; n = n + 1) begin
        re[n] = cos16[n];
        im[n] = 0.0;
      end
      fft();
      s16 = sfdr(tone_bin[t]);

      for (n = 0; n < N; n = n + 1) begin
        re[n] = dac14(cos16[n]);
        im[n] = 0.0;
      end
      fft();
      s14 = sfdr(tone_bin[t]);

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
