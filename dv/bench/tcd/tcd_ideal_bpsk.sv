// Coherent BPSK detector on given carrier, subcarrier and bit timing: the bench's ideal reference

// verilator lint_off BLKSEQ
// verilator lint_off PROCASSINIT
// The detector state is a chain of real-valued updates within one clock, started from declared values.

module tcd_ideal_bpsk (
    input  logic    clk,
    input  logic    sample_valid,
    input  var real sample_i,
    input  var real sample_q,
    input  var real carrier,
    input  var real subcarrier,
    input  longint  bit_index,
    output logic    bit_done,
    output longint  bit_done_index,
    output real     bit_soft
);

  localparam real TWO_PI = 6.283185307179586;

  longint current = -1;
  bit     whole = 1'b0;
  real    sum = 0.0;

  // The matched filter is the subcarrier fundamental over the bit. Its odd harmonics and the
  // carrier's in-phase part are orthogonal to it over whole subcarrier cycles.
  always @(posedge clk) begin
    real rotated_q;
    bit_done <= 1'b0;
    if (sample_valid) begin
      if (bit_index != current) begin
        if (whole && current >= 0) begin
          bit_done <= 1'b1;
          bit_done_index <= current;
          bit_soft <= sum;
        end
        whole   = (current >= 0);
        current = bit_index;
        sum     = 0.0;
      end
      rotated_q = sample_q * $cos(TWO_PI * carrier) - sample_i * $sin(TWO_PI * carrier);
      sum += rotated_q * $sin(TWO_PI * subcarrier);
    end
  end

endmodule
