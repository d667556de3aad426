// Bound checks of rbx_ddc: strobe periods, quiet when disabled, commit handshake
module rbx_ddc_chk (
    input wire clk,
    input wire rst_n,
    input wire cfg_reload,
    input wire cfg_pending,
    input wire cfg_ack,
    input wire ddc_en_q,
    input wire ddc_valid,
    input wire [15:0] ddc_i,
    input wire [15:0] ddc_q,
    input wire ddc_fullscale,
    input wire acq_valid,
    input wire [15:0] acq_i,
    input wire [15:0] acq_q,
    input wire evt_sat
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

  a_ddc_period :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_alive_q || !chk_reset_seen) ddc_valid |=> !ddc_valid [* 7] ##1 ddc_valid);

  a_acq_period :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_alive_q || !chk_reset_seen) acq_valid |=> !acq_valid [* 127] ##1 acq_valid);

  a_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_alive_q || !chk_reset_seen)
      !ddc_en_q |-> (ddc_i == 16'd0) && (ddc_q == 16'd0) && (acq_i == 16'd0) && (acq_q == 16'd0)
      && !ddc_fullscale);

  a_sat_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_alive_q || !chk_reset_seen) $past(
      !ddc_en_q
  ) && !ddc_en_q |-> !evt_sat);

  a_ack :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_alive_q || !chk_reset_seen) cfg_ack |-> cfg_pending && !cfg_reload);

  // The first edge in reset is skipped, because the flops may not have seen the reset before it.
  logic chk_in_reset_q = 1'b0;
  always @(posedge clk) chk_in_reset_q <= !rst_n;

  a_ack_reset :
  assert property (@(posedge clk) !rst_n && chk_in_reset_q |-> !cfg_ack);

endmodule

bind rbx_ddc rbx_ddc_chk u_ddc_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_reload(cfg_reload),
    .cfg_pending(cfg_pending),
    .cfg_ack(cfg_ack),
    .ddc_en_q(ddc_en_q),
    .ddc_valid(ddc_valid),
    .ddc_i(ddc_i),
    .ddc_q(ddc_q),
    .ddc_fullscale(ddc_fullscale),
    .acq_valid(acq_valid),
    .acq_i(acq_i),
    .acq_q(acq_q),
    .evt_sat(evt_sat)
);
