// Bound checks of rbx_agc: fixed latency, disabled word, one compensation in flight, gain range
module rbx_agc_chk (
    input wire clk,
    input wire rst_n,
    input wire cfg_reload,
    input wire cfg_pending,
    input wire cfg_ack,
    input wire agc_en_q,
    input wire [7:0] agc_init_q,
    input wire ddc_valid,
    input wire agc_valid,
    input wire [7:0] agc_gain,
    input wire agc_pending,
    input wire signed [23:0] agc_total_gain,
    input wire signed [10:0] agc_digital_gain,
    input wire agc_running
);

  // Properties wait for the first reset, because a random start state has no defined past before it.
  logic chk_reset_seen;
  initial chk_reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) chk_reset_seen <= 1'b1;

  // high from the first clock that the unit runs, so no attempt starts on the reset edge
  reg chk_alive_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_alive_q <= 1'b0;
    else chk_alive_q <= 1'b1;
  end

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_alive_q || !chk_reset_seen) ddc_valid |-> ##5 agc_valid);

  a_no_extra_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_alive_q || !chk_reset_seen) agc_valid |-> $past(
      ddc_valid, 5
  ));

  a_disabled_word :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_alive_q || !chk_reset_seen) !agc_en_q && $past(
      !agc_en_q
  ) |-> agc_gain == $past(
      agc_init_q
  ));

  a_disabled_unity :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_alive_q || !chk_reset_seen) !agc_en_q && $past(
      !agc_en_q, 2
  ) |-> agc_digital_gain == 11'sd0);

  // a new word is sent only after the previous compensation has landed
  a_one_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_alive_q || !chk_reset_seen) agc_en_q && $past(
      agc_en_q
  ) && (agc_gain != $past(
      agc_gain
  )) |-> !$past(
      agc_pending
  ));

  a_gain_floor :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_alive_q || !chk_reset_seen)
      agc_running |-> agc_total_gain >= -(24'sd4 <<< 16));

  a_ack :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_alive_q || !chk_reset_seen) cfg_ack |-> cfg_pending && !cfg_reload);

  // The first edge in reset is skipped, because the flops may not have seen the reset before it.
  logic chk_in_reset_q = 1'b0;
  always @(posedge clk) chk_in_reset_q <= !rst_n;

  a_ack_reset :
  assert property (@(posedge clk) !rst_n && chk_in_reset_q |-> !cfg_ack);

endmodule

bind rbx_agc rbx_agc_chk u_agc_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_reload(cfg_reload),
    .cfg_pending(cfg_pending),
    .cfg_ack(cfg_ack),
    .agc_en_q(agc_en_q),
    .agc_init_q(agc_init_q),
    .ddc_valid(ddc_valid),
    .agc_valid(agc_valid),
    .agc_gain(agc_gain),
    .agc_pending(agc_pending),
    .agc_total_gain(agc_total_gain),
    .agc_digital_gain(agc_digital_gain),
    .agc_running(agc_running)
);
