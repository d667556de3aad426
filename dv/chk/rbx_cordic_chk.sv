// Every vector into the CORDIC pipeline leaves as one angle, exactly ITER + 2 clocks later.
module rbx_cordic_chk #(
    parameter int ITER = 16
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic out_valid
);

  // Properties wait for the first reset, because a random start state has no defined past before it.
  logic chk_reset_seen;
  initial chk_reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) chk_reset_seen <= 1'b1;

  property p_one_out;
    @(posedge clk) disable iff (!rst_n || !chk_reset_seen) in_valid |-> ##(ITER+2) out_valid;
  endproperty

  a_one_out :
  assert property (p_one_out)
  else $error("rbx_cordic_chk: no angle %0d clocks after a vector", ITER + 2);

  property p_no_stray;
    @(posedge clk) disable iff (!rst_n || !chk_reset_seen) out_valid |-> $past(
        in_valid, ITER + 2
    );
  endproperty

  a_no_stray :
  assert property (p_no_stray)
  else $error("rbx_cordic_chk: angle with no vector %0d clocks before", ITER + 2);

endmodule

bind rbx_cordic rbx_cordic_chk #(
    .ITER(ITER)
) u_cordic_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .out_valid(out_valid)
);
