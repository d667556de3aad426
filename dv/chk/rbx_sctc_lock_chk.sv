// Bound assertions for rbx_sctc_lock: symbol spacing, soft-bit timing and codes, decision timing
module rbx_sctc_lock_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       enable,
    input logic       restart,
    input logic       lock_start,
    input logic [4:0] lock_step_q,
    input logic       soft_start,
    input logic       soft_valid,
    input logic [5:0] soft_bit,
    input logic       evt_lock,
    input logic       evt_loss
);

  // Properties wait for the first reset, because a random start state has no defined past before it.
  logic chk_reset_seen;
  initial chk_reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) chk_reset_seen <= 1'b1;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || !chk_reset_seen || !enable || restart);

  // the soft-bit dividers of a symbol must finish before the next one starts
  symbol_spacing :
  assert property (lock_start |-> ##1 !lock_start [* 39])
  else $error("rbx_sctc_lock_chk: symbol strobes closer than 40 clocks");

  symbol_taken :
  assert property (lock_start |-> lock_step_q == 5'd0)
  else $error("rbx_sctc_lock_chk: symbol strobe during the schedule");

  soft_timing :
  assert property (soft_start |-> ##29 soft_valid)
  else $error("rbx_sctc_lock_chk: no soft bit 29 clocks after the divider start");

  soft_code :
  assert property (soft_valid |-> soft_bit != 6'd0 && soft_bit != 6'b100000)
  else $error("rbx_sctc_lock_chk: soft bit 0 or -32");

  decision_timing :
  assert property ((evt_lock || evt_loss) |-> $past(lock_step_q) == 5'd23)
  else $error("rbx_sctc_lock_chk: lock event outside the decision step");

endmodule

bind rbx_sctc_lock rbx_sctc_lock_chk u_sctc_lock_chk (
    .clk(clk),
    .rst_n(rst_n),
    .enable(enable),
    .restart(restart),
    .lock_start(lock_start),
    .lock_step_q(lock_step_q),
    .soft_start(lock_step_q == 5'd3),
    .soft_valid(soft_valid),
    .soft_bit(soft_bit),
    .evt_lock(evt_lock),
    .evt_loss(evt_loss)
);
