// DAC monitor: fs/4 demodulation, phase and amplitude, spectrum
`timescale 1ns / 100fs

module rbx_dac_monitor #(
    parameter int DAC_W     = 14,
    parameter int AVG       = 8,
    parameter int FFT_MAX_N = 65536
) (
    input logic                    clk,
    input logic signed [DAC_W-1:0] dac_data
);

  localparam real TWO_PI = 6.283185307179586;

  // demodulated downlink, updated on every falling edge
  real phase_cycles = 0.0;
  real amplitude = 0.0;
  real mean_square = 0.0;
  longint unsigned sample_count = 0;
  int nonzero_count = 0;
  bit quiet = 1'b1;

  real mix_i[AVG];
  real mix_q[AVG];
  real sum_i = 0.0;
  real sum_q = 0.0;
  real avg_i[AVG];
  real avg_q[AVG];
  real sum2_i = 0.0;
  real sum2_q = 0.0;
  real wrapped_last = 0.0;
  int slot = 0;

  // capture buffer for the spectrum
  real capture_buf[];
  int capture_len = 0;
  int capture_fill = 0;
  bit capturing = 1'b0;

  initial begin
    foreach (mix_i[k]) begin
      mix_i[k] = 0.0;
      mix_q[k] = 0.0;
      avg_i[k] = 0.0;
      avg_q[k] = 0.0;
    end
  end

  task automatic restart_phase();
    phase_cycles = wrapped_last;
  endtask

  // Mixing by exp(-j*pi*n/2) moves the fs/4 carrier to zero and its image to
  // fs/2, where two cascaded boxcars of AVG samples have a double null.
  always @(negedge clk) begin
    real x;
    real i_now;
    real q_now;
    real wrapped;
    real step;
    x = $isunknown(dac_data) ? 0.0 : $itor(dac_data);
    case (sample_count % 4)
      0: begin
        i_now = x;
        q_now = 0.0;
      end
      1: begin
        i_now = 0.0;
        q_now = -x;
      end
      2: begin
        i_now = -x;
        q_now = 0.0;
      end
      default: begin
        i_now = 0.0;
        q_now = x;
      end
    endcase
    sum_i = sum_i + i_now - mix_i[slot];
    sum_q = sum_q + q_now - mix_q[slot];
    mix_i[slot] = i_now;
    mix_q[slot] = q_now;
    sum2_i = sum2_i + sum_i - avg_i[slot];
    sum2_q = sum2_q + sum_q - avg_q[slot];
    avg_i[slot] = sum_i;
    avg_q[slot] = sum_q;
    slot = (slot + 1) % AVG;

    amplitude = 2.0 * $sqrt(sum2_i * sum2_i + sum2_q * sum2_q) / (AVG * AVG);
    mean_square = 0.999 * mean_square + 0.001 * x * x;
    if (amplitude > 0.0) begin
      wrapped = $atan2(sum2_q, sum2_i) / TWO_PI;
      step = wrapped - wrapped_last;
      step = step - $floor(step + 0.5);
      phase_cycles = phase_cycles + step;
      wrapped_last = wrapped;
    end

    if (x != 0.0) nonzero_count++;
    quiet = (dac_data === '0);

    if (capturing) begin
      capture_buf[capture_fill] = x;
      capture_fill++;
      if (capture_fill >= capture_len) capturing = 1'b0;
    end
    sample_count++;
  end

  task automatic capture(input int length);
    capture_len = (length > FFT_MAX_N) ? FFT_MAX_N : length;
    capture_buf = new[capture_len];
    capture_fill = 0;
    capturing = 1'b1;
    wait (!capturing);
  endtask

  `include "rbx_sfdr.svh"

  // Spur search over DC to fs/2 with a 4-term Blackman-Harris window. The
  // carrier bin and every frequency in expected_hz are masked by guard_bins
  // either side, as are the first guard_bins bins above DC.
  task automatic measure_sfdr(input int length, input real fs_hz, input real expected_hz[$],
                              input int guard_bins, output real sfdr_dbc, output real carrier_hz,
                              output real spur_hz);
    int expected_bins[$];
    int peak_bin;
    int spur_bin;
    capture(length);
    foreach (expected_hz[e])
      expected_bins.push_back($rtoi($floor(expected_hz[e] / fs_hz * capture_len + 0.5)));
    sfdr_measure(capture_buf, 1'b1, -1, guard_bins, expected_bins, sfdr_dbc, peak_bin, spur_bin);
    carrier_hz = $itor(peak_bin) * fs_hz / capture_len;
    spur_hz = $itor(spur_bin) * fs_hz / capture_len;
  endtask

endmodule
