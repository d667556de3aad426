// Commit handshake checker, bound to every rbx_regs_group.
`timescale 1ns / 1ps
module rbx_regs_chk #(
    parameter int NCFG = 1
) (
    input logic               clk,
    input logic               rst_n,
    input logic               core_rst_n,
    input logic               commit_set,
    input logic               wr_en,
    input logic [32*NCFG-1:0] cfg_shadow,
    input logic [32*NCFG-1:0] cfg_committed,
    input logic               cfg_pending,
    input logic               cfg_ack
);

  // Properties wait for the first reset, because a random start state has no defined past before it.
  logic chk_reset_seen;
  initial chk_reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) chk_reset_seen <= 1'b1;

  wire take = cfg_pending & cfg_ack;

  a_shadow_held :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen) cfg_pending |-> !wr_en)
  else $error("regs: shadow written while its commit was pending");

  a_shadow_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen) cfg_pending |=> $stable(
      cfg_shadow
  ))
  else $error("regs: shadow changed while its commit was pending");

  a_committed_on_ack :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen) take |=> cfg_committed == $past(
      cfg_shadow
  ))
  else $error("regs: committed copy is not the acknowledged shadow");

  a_committed_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen) !take |=> $stable(
      cfg_committed
  ))
  else $error("regs: committed copy changed without an acknowledge");

  a_pending_held :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen) cfg_pending && !cfg_ack |=>
      cfg_pending || !core_rst_n)
  else $error("regs: pending dropped without an acknowledge or a core reset");

  a_pending_cleared :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen) take |=> !cfg_pending)
  else $error("regs: pending still high after its acknowledge");

  a_pending_requested :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen) !cfg_pending ##1 cfg_pending |-> $past(
      commit_set
  ))
  else $error("regs: pending rose without a COMMIT write");

  a_no_pending_in_core_reset :
  assert property (@(posedge clk) !core_rst_n |-> !cfg_pending)
  else $error("regs: pending high while the core is in reset");

  c_ack_collides_with_commit :
  cover property (@(posedge clk) take && commit_set);
  c_ack_after_wait :
  cover property (@(posedge clk) cfg_pending && !cfg_ack ##1 take);

endmodule
