// Floating-point third-order carrier loop with the sine detector normalized by a filtered amplitude

// verilator lint_off BLKSEQ
// verilator lint_off PROCASSINIT
// The loop state is a chain of real-valued updates within one clock, started from declared values.

module cpll_loop_model #(
    parameter int DELAY_CLOCKS = 56
) (
    input logic clk,
    input logic sample_valid,
    input var real sample_i,
    input var real sample_q,
    output logic sample_done,
    output real sample_phase
);

  localparam real TWO_PI = 6.283185307179586;
  localparam real WORD_SCALE = 1.0 / 1099511627776.0;
  localparam int QUEUE = 4;

  // loop settings
  real    amplitude = 0.0;
  real    amp_floor = 1.0;
  int     amp_shift = 0;
  int     next_amp_shift = 0;
  int     dump_exp = 3;
  real    k1 = 0.0;
  real    k2 = 0.0;
  real    k3 = 0.0;
  int     next_dump_exp = 3;
  real    next_k1 = 0.0;
  real    next_k2 = 0.0;
  real    next_k3 = 0.0;
  bit     change_pending = 1'b0;

  // loop state
  real    freq = 0.0;
  real    rate = 0.0;
  real    word = 0.0;
  real    phase = 0.0;
  real    acc_i = 0.0;
  real    acc_q = 0.0;
  int     count = 0;
  longint clock_index = 0;
  longint apply_at              [QUEUE];
  real    apply_word            [QUEUE];
  int     queued = 0;

  // amplitude floor in wipe-off LSB; the amplitude filter is A += (I - A) / 2^shift per dump
  task automatic start(input real preset_word, input real floor_lsb, input int shift, input int d,
                       input real g1, input real g2, input real g3);
    freq = preset_word;
    rate = 0.0;
    word = preset_word;
    amplitude = 0.0;
    amp_floor = floor_lsb;
    amp_shift = shift;
    dump_exp = d;
    k1 = g1;
    k2 = g2;
    k3 = g3;
    acc_i = 0.0;
    acc_q = 0.0;
    count = 0;
    queued = 0;
  endtask

  // taken at the next dump boundary, with the rate integrator rescaled to the new dump length
  task automatic change(input int shift, input int d, input real g1, input real g2, input real g3);
    next_amp_shift = shift;
    next_dump_exp = d;
    next_k1 = g1;
    next_k2 = g2;
    next_k3 = g3;
    change_pending = 1'b1;
  endtask

  always @(posedge clk) begin
    real wiped_i;
    real wiped_q;
    real dump_i;
    real error;
    real angle;

    // word reaches the NCO on this edge
    if (queued > 0 && apply_at[0] == clock_index) begin
      word = apply_word[0];
      for (int k = 0; k < QUEUE - 1; k++) begin
        apply_at[k]   = apply_at[k+1];
        apply_word[k] = apply_word[k+1];
      end
      queued--;
    end

    sample_done <= sample_valid;
    if (sample_valid) begin
      sample_phase <= phase;
      angle   = TWO_PI * phase;
      wiped_i = sample_i * $cos(angle) + sample_q * $sin(angle);
      wiped_q = sample_q * $cos(angle) - sample_i * $sin(angle);
      acc_i += wiped_i;
      acc_q += wiped_q;
      count++;
      if (count == (1 << dump_exp)) begin
        dump_i = acc_i / count;
        error = acc_q / count / ((amplitude > amp_floor) ? amplitude : amp_floor);
        amplitude = amplitude + (dump_i - amplitude) / real'(1 << amp_shift);
        if (change_pending) begin
          rate = rate * $pow(2.0, next_dump_exp - dump_exp);
          k1 = next_k1;
          k2 = next_k2;
          k3 = next_k3;
          amp_shift = next_amp_shift;
          dump_exp = next_dump_exp;
          change_pending = 1'b0;
        end
        if (queued < QUEUE) begin
          apply_at[queued]   = clock_index + longint'(DELAY_CLOCKS);
          apply_word[queued] = freq + k1 * error;
          queued++;
        end
        freq  = freq + k2 * error + rate;
        rate  = rate + k3 * error;
        acc_i = 0.0;
        acc_q = 0.0;
        count = 0;
      end
    end

    phase = phase + word * WORD_SCALE;
    phase = phase - $floor(phase);
    clock_index++;
  end

endmodule
