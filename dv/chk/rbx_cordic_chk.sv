// The time-shared CORDIC takes a new vector only when one of its two ring registers is free, and
// every vector leaves once, after the latency of a fully unrolled CORDIC.
module rbx_cordic_chk #(
    parameter int ITER = 16
) (
    input logic       clk,
    input logic       rst_n,
    input logic       in_valid,
    input logic [1:0] feed_free,
    input logic       out_valid
);

  // Properties wait for the first reset, because a random start state has no defined past before it.
  logic chk_reset_seen;
  initial chk_reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) chk_reset_seen <= 1'b1;

  property p_room;
    @(posedge clk) disable iff (!rst_n || !chk_reset_seen) in_valid |-> (feed_free != 2'b00);
  endproperty

  a_room :
  assert property (p_room)
  else $error("rbx_cordic_chk: vector taken while two others are still in the ring");

  property p_one_out;
    @(posedge clk) disable iff (!rst_n || !chk_reset_seen) in_valid |-> ##(ITER + 2) out_valid;
  endproperty

  a_one_out :
  assert property (p_one_out)
  else $error("rbx_cordic_chk: no angle %0d clocks after a vector", ITER + 2);

endmodule

bind rbx_cordic rbx_cordic_chk #(
    .ITER(ITER)
) u_cordic_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .feed_free(cordic_feed_free),
    .out_valid(out_valid)
);
