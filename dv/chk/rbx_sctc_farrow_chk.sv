// Bound assertions for rbx_sctc_farrow: strobe spacing, one output an input and the output timing
module rbx_sctc_farrow_chk (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic far_due_s1,
    input logic out_valid
);

  // Properties wait for the first reset, because a random start state has no defined past before it.
  logic chk_reset_seen;
  initial chk_reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) chk_reset_seen <= 1'b1;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || !chk_reset_seen); strobe_spacing :
  assert property (in_valid |-> ##1 !in_valid [* 7])
  else $error("rbx_sctc_farrow_chk: input strobes closer than eight clocks");

  due_after_strobe :
  assert property (far_due_s1 |-> $past(in_valid))
  else $error("rbx_sctc_farrow_chk: output due without an input strobe");

  // The multiplier's second pass ends 9 clocks after the due flag.
  output_timing :
  assert property (far_due_s1 |-> ##9 out_valid)
  else $error("rbx_sctc_farrow_chk: no output 9 clocks after the due flag");

endmodule

bind rbx_sctc_farrow rbx_sctc_farrow_chk u_sctc_farrow_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .far_due_s1(far_due_s1),
    .out_valid(out_valid)
);
