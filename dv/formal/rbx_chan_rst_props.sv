// Channel reset flop: the net follows the bit one clock late, held data and net agree, and the reload
// is the first clock after the net releases
module rbx_chan_rst_props (
    input logic clk,
    input logic rst_n,
    input logic hold,
    input logic chan_rst_n,
    input logic chan_held,
    input logic chan_reload
);

  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
    else reset_seen <= reset_seen;
  end

  // the clock before, with the core reset counted as held
  logic run_last;
  logic hold_last;
  logic held_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_last  <= 1'b0;
      hold_last <= 1'b0;
      held_last <= 1'b1;
    end else begin
      run_last  <= 1'b1;
      hold_last <= hold;
      held_last <= chan_held;
    end
  end

  logic net_ok;
  logic follow_ok;
  logic reload_ok;

  assign net_ok    = chan_rst_n == !chan_held;
  assign follow_ok = chan_held == (!run_last || hold_last);
  assign reload_ok = chan_reload == (held_last && !chan_held);

`ifdef FORMAL
  always @(*) begin
    if (reset_seen) begin
      assert (net_ok);
      if (rst_n) begin
        assert (follow_ok);
        assert (reload_ok);
      end
    end
  end
`else
  a_net :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) net_ok);
  a_follow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) follow_ok);
  a_reload :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) reload_ok);
`endif

endmodule
