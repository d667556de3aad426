// Bound assertions for rbx_sctc_derot: strobe spacing and output timing
module rbx_sctc_derot_chk (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic out_valid
);

  // Properties wait for the first reset, because a random start state has no defined past before it.
  logic chk_reset_seen;
  initial chk_reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) chk_reset_seen <= 1'b1;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || !chk_reset_seen);

  // the captured sample is copied on the fifth clock after its strobe
  strobe_spacing :
  assert property (in_valid |-> ##1 !in_valid [* 4])
  else $error("rbx_sctc_derot_chk: input strobes closer than five clocks");

  output_latency :
  assert property (in_valid |-> ##13 out_valid)
  else $error("rbx_sctc_derot_chk: no output 13 clocks after the input strobe");

endmodule

bind rbx_sctc_derot rbx_sctc_derot_chk u_sctc_derot_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .out_valid(out_valid)
);
