// The time-shared CORDIC takes a new vector only when its stage is free: a vector may arrive in
// the clock of the last rotation pair, never earlier, and every vector leaves once.
module rbx_cordic_chk #(
    parameter int ITER = 16
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic busy,
    input logic last,
    input logic out_valid
);

  // Properties wait for the first reset, because a random start state has no defined past before it.
  logic chk_reset_seen;
  initial chk_reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) chk_reset_seen <= 1'b1;

  property p_spacing;
    @(posedge clk) disable iff (!rst_n || !chk_reset_seen) in_valid |-> (!busy || last);
  endproperty

  a_spacing :
  assert property (p_spacing)
  else $error("rbx_cordic_chk: vector taken while rotation pair of the last one is still running");

  property p_one_out;
    @(posedge clk) disable iff (!rst_n || !chk_reset_seen) in_valid |-> ##(ITER / 2 + 1) out_valid;
  endproperty

  a_one_out :
  assert property (p_one_out)
  else $error("rbx_cordic_chk: no angle %0d clocks after a vector", ITER / 2 + 1);

endmodule

bind rbx_cordic rbx_cordic_chk #(
    .ITER(ITER)
) u_cordic_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .busy     (cordic_busy_q),
    .last     (cordic_last),
    .out_valid(out_valid)
);
