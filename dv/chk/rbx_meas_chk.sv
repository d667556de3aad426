// Snapshot invariants: the snapshot changes only with a latch event, each latch advances the
// sequence number by one, and an overrun comes with its latch
module rbx_meas_chk #(
    parameter int NSTAT = 16
) (
    input logic                clk,
    input logic                rst_n,
    input logic [32*NSTAT-1:0] stat_data,
    input logic                evt_latch,
    input logic                evt_overrun
);

  // the snapshot is every status word but STATE (word 15), which is read live
  localparam int LIVE = 15;
  localparam logic [32*NSTAT-1:0] LIVE_MASK = {{(32 * (NSTAT - 1)) {1'b0}}, 32'hFFFF_FFFF} << (32 * LIVE);

  // Properties wait for the first reset, because a random start state has no defined past before it.
  logic chk_reset_seen;
  initial chk_reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) chk_reset_seen <= 1'b1;

  logic chk_armed;
  initial chk_armed = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_armed <= 1'b0;
    else chk_armed <= chk_reset_seen;
  end

  int fail_count = 0;

  wire [32*NSTAT-1:0] snapshot = stat_data & ~LIVE_MASK;
  wire [15:0] seq = stat_data[15:0];

  a_overrun_latch :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen) evt_overrun |-> evt_latch)
  else begin
    fail_count++;
    $error("rbx_meas_chk: overrun without a latch");
  end

  a_snapshot_held :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed)
      !evt_latch |-> snapshot == $past(
      snapshot
  ))
  else begin
    fail_count++;
    $error("rbx_meas_chk: snapshot changed without a latch");
  end

  a_seq_step :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) evt_latch |-> seq == $past(
      seq
  ) + 16'd1)
  else begin
    fail_count++;
    $error("rbx_meas_chk: sequence number did not advance by one");
  end

endmodule
