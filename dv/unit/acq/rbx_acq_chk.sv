// Assertions on rbx_acq ports and block handover
module rbx_acq_chk (
    input logic clk,
    input logic rst_n,
    input logic acq_valid,
    input logic acq_done,
    input logic acq_found,
    input logic evt_done,
    input logic evt_fail,
    input logic cfg_ack,
    input logic cfg_pending,
    input logic fill_block_end,
    input logic handover_blocked,
    input logic engine_busy
);

  // Properties wait for the first reset, because a random start state has no defined past before it.
  logic chk_reset_seen;
  initial chk_reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) chk_reset_seen <= 1'b1;

  localparam int MIN_SPACING = 32;

  // result pulses
  a_found_with_done :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen) acq_found |-> acq_done);

  a_done_one_clock :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen) acq_done |=> !acq_done);

  a_event_matches_result :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
                   (evt_done == (acq_done && acq_found)) && (evt_fail == (acq_done && !acq_found)));

  // commit handshake
  a_ack_needs_pending :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen) cfg_ack |-> cfg_pending);

  // a full block never waits for the engine at the specified strobe spacing
  a_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen) (fill_block_end && !handover_blocked) |-> !engine_busy);

  a_strobe_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen) acq_valid |=> !acq_valid [* MIN_SPACING - 1]);

endmodule
