// DDC stand-in for the telecommand bench, carrying the true phases and bits at its group delay

// verilator lint_off BLKSEQ
// verilator lint_off PROCASSINIT
// The filter state is a chain of real-valued updates within one clock, started from declared values.

module tcd_bench_frontend #(
    parameter int TAPS = 31,
    parameter real CUTOFF_HZ = 3.4e6,
    parameter real SAMPLE_HZ = 8.0e6
) (
    input  logic                      clk,
    input  logic                      in_valid,
    input  var real                   in_i,
    input  var real                   in_q,
    input  var real                   in_carrier,
    input  var real                   in_subcarrier,
    input  var real                   in_bit,
    input  longint                    in_bit_index,
    output logic                      out_valid,
    output logic signed        [15:0] out_i,
    output logic signed        [15:0] out_q,
    output real                       out_carrier,
    output real                       out_subcarrier,
    output real                       out_bit,
    output longint                    out_bit_index
);

  localparam real TWO_PI = 6.283185307179586;
  localparam int DELAY = (TAPS - 1) / 2;

  real taps[TAPS];
  real hist_i[TAPS];
  real hist_q[TAPS];
  real hist_carrier[TAPS];
  real hist_subcarrier[TAPS];
  real hist_bit[TAPS];
  longint hist_index[TAPS];

  real scale = 1.0;
  int clipped = 0;
  real noise_gain;

  task automatic set_scale(input real lsb_per_unit);
    scale = lsb_per_unit;
  endtask

  // Blackman-windowed sinc, unity gain at DC
  initial begin
    real sum;
    real half;
    real x;
    real window;
    half = (TAPS - 1) / 2.0;
    sum  = 0.0;
    for (int n = 0; n < TAPS; n++) begin
      x = (n - half) / SAMPLE_HZ;
      window = 0.42 - 0.5 * $cos(TWO_PI * n / (TAPS - 1)) + 0.08 * $cos(2.0 * TWO_PI * n / (TAPS - 1));
      if (n == TAPS / 2) taps[n] = 2.0 * CUTOFF_HZ / SAMPLE_HZ;
      else taps[n] = $sin(TWO_PI * CUTOFF_HZ * x) / (3.141592653589793 * x) / SAMPLE_HZ;
      taps[n] = taps[n] * window;
      sum += taps[n];
    end
    noise_gain = 0.0;
    for (int n = 0; n < TAPS; n++) begin
      taps[n] = taps[n] / sum;
      noise_gain += taps[n] * taps[n];
      hist_i[n] = 0.0;
      hist_q[n] = 0.0;
      hist_carrier[n] = 0.0;
      hist_subcarrier[n] = 0.0;
      hist_bit[n] = 1.0;
      hist_index[n] = -1;
    end
  end

  function automatic logic signed [15:0] quantize(input real x);
    real r;
    r = $floor(x + 0.5);
    if (r - x == 0.5 && (longint'(r) % 2) != 0) r = r - 1.0;
    if (r > 32767.0) begin
      clipped++;
      r = 32767.0;
    end
    if (r < -32768.0) begin
      clipped++;
      r = -32768.0;
    end
    return 16'(longint'(r));
  endfunction

  always @(posedge clk) begin
    real acc_i;
    real acc_q;
    out_valid <= 1'b0;
    if (in_valid) begin
      for (int n = TAPS - 1; n > 0; n--) begin
        hist_i[n] = hist_i[n-1];
        hist_q[n] = hist_q[n-1];
        hist_carrier[n] = hist_carrier[n-1];
        hist_subcarrier[n] = hist_subcarrier[n-1];
        hist_bit[n] = hist_bit[n-1];
        hist_index[n] = hist_index[n-1];
      end
      hist_i[0] = in_i;
      hist_q[0] = in_q;
      hist_carrier[0] = in_carrier;
      hist_subcarrier[0] = in_subcarrier;
      hist_bit[0] = in_bit;
      hist_index[0] = in_bit_index;
      acc_i = 0.0;
      acc_q = 0.0;
      for (int n = 0; n < TAPS; n++) begin
        acc_i += taps[n] * hist_i[n];
        acc_q += taps[n] * hist_q[n];
      end
      out_valid <= 1'b1;
      out_i <= quantize(acc_i * scale);
      out_q <= quantize(acc_q * scale);
      out_carrier <= hist_carrier[DELAY];
      out_subcarrier <= hist_subcarrier[DELAY];
      out_bit <= hist_bit[DELAY];
      out_bit_index <= hist_index[DELAY];
    end
  end

endmodule
