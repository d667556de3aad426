// Internal check: the wipe-off and the false-lock detector share one sin/cos unit
module rbx_cpll_trig_chk (
    input logic clk,
    input logic rst_n,
    input logic trig_wipe_slot,
    input logic trig_fl_slot
);

  // Properties wait for the first reset, because a random start state has no defined past before it.
  logic chk_reset_seen;
  initial chk_reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) chk_reset_seen <= 1'b1;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || !chk_reset_seen);

  // the shared sin/cos unit never gets two phases in one clock
  trig_no_clash :
  assert property (!(trig_wipe_slot && trig_fl_slot))
  else $error("rbx_cpll_chk: false-lock lookup in the wipe-off clock of the sin/cos unit");

endmodule

bind rbx_cpll rbx_cpll_trig_chk u_rbx_cpll_trig_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .trig_wipe_slot(u_wipe.wipe_valid_pipe[0]),
    .trig_fl_slot  (u_fldet.fl_in_trig)
);
