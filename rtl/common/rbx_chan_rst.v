// Channel reset of one receiver channel
//
// The channel's reset net is a flop, cleared at once by the core reset and otherwise clocked from
// the channel reset bit, so it cannot glitch when the core reset and the bit change on one edge.
// It releases one clock after the core reset, so the channel gives its own reload pulse in the
// first clock after its net releases, whatever released it.
module rbx_chan_rst (
    input  wire clk,
    input  wire rst_n,
    input  wire hold,
    output wire chan_rst_n,
    output wire chan_held,
    output wire chan_reload
);

  // verilator lint_off SYNCASYNCNET
  // chan_rst_n is only a reset net; units that need the state as data read chan_held
  reg rst_q;
  // verilator lint_on SYNCASYNCNET
  reg held_q;
  reg reload_q;

  // reset net
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rst_q <= 1'b0;
    else rst_q <= ~hold;
  end

  // the same state as data, and the reload
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q   <= 1'b1;
      reload_q <= 1'b0;
    end else begin
      held_q   <= hold;
      reload_q <= held_q & ~hold;
    end
  end

  assign chan_rst_n  = rst_q;
  assign chan_held   = held_q;
  assign chan_reload = reload_q;

endmodule
