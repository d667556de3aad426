// Telecommand sink: AXI4-Stream soft bits with random backpressure
`timescale 1ns / 100fs

module rbx_tc_sink #(
    parameter int SEED = 23
) (
    input  logic       clk,
    input  logic       rst_n,
    input  logic [7:0] tc_tdata,
    input  logic       tc_tvalid,
    output logic       tc_tready,
    input  logic       tc_bit,
    input  logic       tc_clk,
    input  logic       tc_lock
);

  int ready_percent = 70;
  int unsigned seed_state = SEED;
  int unsigned beat_count = 0;
  int unsigned serial_count = 0;
  int unsigned protocol_errors = 0;
  logic [5:0] soft_bits[$];
  bit serial_bits[$];

  logic held_valid = 1'b0;
  logic [7:0] held_data = '0;
  logic tc_clk_last = 1'b0;

  initial tc_tready = 1'b0;

  task automatic set_ready_percent(input int percent);
    ready_percent = percent;
  endtask

  always @(posedge clk) begin
    seed_state = seed_state * 1664525 + 1013904223;
    tc_tready <= ((seed_state >> 8) % 100) < ready_percent;
  end

  // stream rules checked at every edge
  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      if ($isunknown(tc_tvalid)) begin
        protocol_errors++;
        $error("tc sink: tc_tvalid unknown");
      end else if (tc_tvalid) begin
        if (tc_tdata[7:6] !== 2'b00) begin
          protocol_errors++;
          $error("tc sink: tc_tdata[7:6] not zero");
        end
        if (held_valid && tc_tdata !== held_data) begin
          protocol_errors++;
          $error("tc sink: tc_tdata changed while stalled");
        end
      end else if (held_valid) begin
        protocol_errors++;
        $error("tc sink: tc_tvalid dropped without a handshake");
      end
      if (tc_tvalid === 1'b1 && tc_tready === 1'b1) begin
        soft_bits.push_back(tc_tdata[5:0]);
        beat_count++;
      end
      held_valid <= (tc_tvalid === 1'b1) && (tc_tready !== 1'b1);
      held_data  <= tc_tdata;
      if (tc_clk === 1'b1 && tc_clk_last !== 1'b1) begin
        serial_bits.push_back(tc_bit);
        serial_count++;
      end
    end else begin
      held_valid <= 1'b0;
    end
    tc_clk_last <= tc_clk;
  end

endmodule
