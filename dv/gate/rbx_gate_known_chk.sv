// Control outputs of a netlist must be known once both resets are released
module rbx_gate_known_chk #(
    parameter int SETTLE   = 8,
    parameter int CHANNELS = 1
) (
    input logic       clk,
    input logic       rst_n,
    input logic       presetn,
    input logic       pready,
    input logic       pslverr,
    input logic       irq,
    input logic       tc_tvalid,
    input logic       tc_bit,
    input logic       tc_clk,
    input logic       tc_lock,
    input logic       tm_clk,
    input logic [7:0] agc_gain,
    input logic       tc1_tvalid,
    input logic       tc1_bit,
    input logic       tc1_clk,
    input logic       tc1_lock,
    input logic [7:0] agc1_gain
);

  // channel 1 only where it is built
  wire [11:0] channel1 = CHANNELS == 2 ? {tc1_tvalid, tc1_bit, tc1_clk, tc1_lock, agc1_gain} : '0;

  wire [27:0] controls = {
    pready, pslverr, irq, tc_tvalid, tc_bit, tc_clk, tc_lock, tm_clk, agc_gain, channel1
  };

  // The reset synchronizers need a few clocks before the outputs can settle.
  int unsigned released = 0;
  int unsigned fail_count = 0;
  longint unsigned check_count = 0;

  always @(posedge clk) begin
    if (rst_n !== 1'b1 || presetn !== 1'b1) begin
      released <= 0;
    end else if (released < SETTLE) begin
      released <= released + 1;
    end else begin
      check_count <= check_count + 1;
      if ($isunknown(controls)) begin
        fail_count <= fail_count + 1;
        // pready pslverr irq tc_tvalid tc_bit tc_clk tc_lock tm_clk agc_gain[7:0]
        // tc1_tvalid tc1_bit tc1_clk tc1_lock agc1_gain[7:0]
        if (fail_count < 4) $error("unknown control output: %b", controls);
      end
    end
  end

endmodule
