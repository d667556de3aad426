// Bound assertions for rbx_sctc_timing: error strobe spacing and the output timing
module rbx_sctc_timing_chk (
    input logic clk,
    input logic rst_n,
    input logic err_valid,
    input logic tl_start,
    input logic out_valid
);

  `include "rbx_sctc_defs.vh"

  // Properties wait for the first reset, because a random start state has no defined past before it.
  logic chk_reset_seen;
  initial chk_reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) chk_reset_seen <= 1'b1;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || !chk_reset_seen);

  // The coefficients of an update are held until its integral product has been scaled.
  strobe_spacing :
  assert property (err_valid |-> ##1 !err_valid [* RBX_SCTC_TL_SPACING - 1])
  else $error("rbx_sctc_timing_chk: error strobes closer than %0d clocks", RBX_SCTC_TL_SPACING);

  output_timing :
  assert property (out_valid |-> $past(tl_start, RBX_SCTC_TL_LATENCY))
  else
    $error(
        "rbx_sctc_timing_chk: correction without an error %0d clocks before", RBX_SCTC_TL_LATENCY
    );

endmodule

bind rbx_sctc_timing rbx_sctc_timing_chk u_sctc_timing_chk (
    .clk(clk),
    .rst_n(rst_n),
    .err_valid(err_valid),
    .tl_start(tl_start),
    .out_valid(out_valid)
);
