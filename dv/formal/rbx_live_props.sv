// Live outputs of the reset control: each equals the reset net it stands for, in every clock
module rbx_live_props (
    input logic       clk,
    input logic       core_rst_n,
    input logic       apb_rst_n,
    input logic       core_live,
    input logic       apb_live,
    input logic [1:0] chan_rst_n,
    input logic [1:0] chan_live
);

  logic core_ok;
  logic apb_ok;
  logic [1:0] chan_ok;

  assign core_ok = core_live == core_rst_n;
  assign apb_ok  = apb_live == apb_rst_n;
  assign chan_ok = ~(chan_live ^ chan_rst_n);

`ifdef FORMAL
  always @(*) begin
    assert (core_ok);
    assert (apb_ok);
    assert (chan_ok[0]);
    assert (chan_ok[1]);
  end
`else
  // the nets have no defined value before the first reset of both domains
  logic reset_seen = 1'b0;
  always @(posedge clk) if (!core_rst_n && !apb_rst_n) reset_seen <= 1'b1;

  a_core_live :
  assert property (@(posedge clk) disable iff (!reset_seen) core_ok);
  a_apb_live :
  assert property (@(posedge clk) disable iff (!reset_seen) apb_ok);
  a_chan0_live :
  assert property (@(posedge clk) disable iff (!reset_seen) chan_ok[0]);
  a_chan1_live :
  assert property (@(posedge clk) disable iff (!reset_seen) chan_ok[1]);
`endif

endmodule
