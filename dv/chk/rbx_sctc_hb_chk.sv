// Bound assertions for rbx_sctc_hbcascade: strobe spacing and the shared engine's schedule
module rbx_sctc_hb_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       in_valid,
    input logic [5:0] hb_arrive_even,
    input logic [5:0] hb_pending_q,
    input logic       hb_run_q,
    input logic [2:0] hb_stage_q
);

  // Properties wait for the first reset, because a random start state has no defined past before it.
  logic chk_reset_seen;
  initial chk_reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) chk_reset_seen <= 1'b1;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || !chk_reset_seen);

  wire [5:0] chk_busy = hb_run_q ? (6'd1 << hb_stage_q) : 6'd0;

  strobe_spacing :
  assert property (in_valid |-> ##1 !in_valid [* 7])
  else $error("rbx_sctc_hb_chk: input strobes closer than eight clocks");

  // An even sample shifts the delay line that a pending or running output still has to read.
  no_overrun :
  assert property ((hb_arrive_even & (hb_pending_q | chk_busy)) == 6'd0)
  else $error("rbx_sctc_hb_chk: even sample on a stage whose output is not yet read");

endmodule

bind rbx_sctc_hbcascade rbx_sctc_hb_chk u_sctc_hb_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .hb_arrive_even(hb_arrive_even),
    .hb_pending_q(hb_pending_q),
    .hb_run_q(hb_run_q),
    .hb_stage_q(hb_stage_q)
);
