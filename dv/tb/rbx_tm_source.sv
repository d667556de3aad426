// Telemetry encoder: NRZ bits on the rising edge of tm_clk
`timescale 1ns / 100fs

module rbx_tm_source #(
    parameter int SEED     = 11,
    parameter int MAX_BITS = 65536
) (
    input  logic clk,
    input  logic tm_clk,
    output logic tm_data
);

  // pattern: 0 random from SEED, 1 alternating, 2 all ones, 3 all zeros
  int pattern = 0;
  real output_delay_ns = 3.0;
  int unsigned seed_state = SEED;
  int unsigned bit_count = 0;
  longint unsigned edge_cycle[$];
  bit sent_bits[$];
  logic tm_clk_last = 1'b0;
  longint unsigned cycle = 0;

  initial tm_data = 1'b0;

  task automatic set_pattern(input int kind);
    pattern = kind;
  endtask

  function automatic bit next_bit();
    case (pattern)
      1: return bit_count[0];
      2: return 1'b1;
      3: return 1'b0;
      default: begin
        seed_state = seed_state * 1103515245 + 12345;
        return seed_state[16];
      end
    endcase
  endfunction

  // The encoder answers tm_clk asynchronously a few ns after the edge.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (tm_clk === 1'b1 && tm_clk_last !== 1'b1) begin
      bit b;
      b = next_bit();
      bit_count++;
      if (sent_bits.size() < MAX_BITS) begin
        sent_bits.push_back(b);
        edge_cycle.push_back(cycle);
      end
      tm_data <= #(output_delay_ns) b;
    end
    tm_clk_last <= tm_clk;
  end

endmodule
