// No accumulator saturates while the carrier is locked
module rbx_sat_chk (
    input logic clk,
    input logic rst_n,
    input logic cpll_lock,
    input logic ddc_evt_sat,
    input logic agc_evt_sat,
    input logic cpll_evt_sat
);

  // Properties wait for the first reset, because a random start state has no defined past before it.
  logic chk_reset_seen;
  initial chk_reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) chk_reset_seen <= 1'b1;

  int unsigned fail_count = 0;

  wire any_sat = ddc_evt_sat | agc_evt_sat | cpll_evt_sat;

  a_no_sat_in_lock :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen) cpll_lock |-> !any_sat)
  else begin
    fail_count++;
    $error("saturation in lock: ddc %0b agc %0b cpll %0b", ddc_evt_sat, agc_evt_sat, cpll_evt_sat);
  end

  always @(posedge clk) begin
    if (rst_n && chk_reset_seen) f_no_sat_in_lock : assert (!(cpll_lock && any_sat));
  end

endmodule
