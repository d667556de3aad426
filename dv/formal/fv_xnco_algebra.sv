// Algebra of one exact clock: with N*q + r = M*F modulo 2^40 and the remainder below N, a step of
// q plus the carry and a remainder step of r less N on a carry give N*dP_dn + dR = M*F modulo 2^40
module fv_xnco_algebra (
    input logic [11:0] n,
    input logic [11:0] m,
    input logic [39:0] word,
    input logic [39:0] q,
    input logic [11:0] r,
    input logic [11:0] rem,
    input logic        carry
);

  logic [12:0] rem_sum;
  logic [11:0] rem_next;
  logic [39:0] down_step;
  logic [39:0] rem_step;
  logic [39:0] balance;

  assign rem_sum   = {1'b0, rem} + {1'b0, r};
  assign rem_next  = carry ? 12'(rem_sum - {1'b0, n}) : rem_sum[11:0];
  assign down_step = q + {39'd0, carry};
  assign rem_step  = {28'd0, rem_next} - {28'd0, rem};
  assign balance   = {28'd0, n} * down_step + rem_step - {28'd0, m} * word;

  always @(*) begin
    // the ratio unit's promise, and the remainder invariant of the step proof
    assume ({28'd0, n} * q + {28'd0, r} == {28'd0, m} * word);
    assume (r < n);
    assume (rem < n);
    // The carry is a free bit tied to its compare, so that the solver splits on it.
    assume (carry == (rem_sum >= {1'b0, n}));
    assert (balance == 40'd0);
    assert (rem_next < n);
  end

endmodule
