// Telecommand output properties: stream hold, bits gated by lock, every decided bit sent or counted
//
// From a counter clear with an empty queue, the bits taken (BITS) less the bits dropped (DROPS)
// equal the bits queued plus the bits handed over on the stream, so nothing is lost or duplicated
// between the decision and the port.
module rbx_tcd_out_props #(
    parameter integer COUNT_W = 5
) (
    input logic        clk,
    input logic        rst_n,
    input logic        out_en,
    input logic        count_clear,
    input logic        bit_lock,
    input logic        soft_valid,
    input logic [ 7:0] tc_tdata,
    input logic        tc_tvalid,
    input logic        tc_tready,
    input logic [COUNT_W-1:0] fifo_count,
    input logic [31:0] bit_count,
    input logic [15:0] drop_count
);

  // The properties wait for the first reset, because a random start state has no defined past.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
    else reset_seen <= reset_seen;
  end

  logic hold_last;
  logic [7:0] data_last;
  logic en_run;
  logic [15:0] sent_count;
  logic [COUNT_W-1:0] count_last;
  logic take_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_last <= 1'b0;
      data_last <= '0;
      en_run <= 1'b0;
      sent_count <= '0;
      count_last <= '0;
      take_last <= 1'b0;
    end else begin
      hold_last <= tc_tvalid & ~tc_tready;
      data_last <= tc_tdata;
      count_last <= fifo_count;
      take_last <= out_en & bit_lock & soft_valid;
      // the relation is checked from a counter clear that finds the queue empty
      if (count_clear) begin
        en_run <= (fifo_count == 0) || (fifo_count == 1 && tc_tvalid && tc_tready);
        sent_count <= '0;
      end else if (tc_tvalid && tc_tready) begin
        sent_count <= sent_count + 16'd1;
      end
    end
  end

  logic hold_ok;
  logic gate_ok;
  logic conserve_ok;

  assign hold_ok = !hold_last || (tc_tvalid && tc_tdata == data_last);
  assign gate_ok = !(fifo_count > count_last) || take_last;
  assign conserve_ok = !(en_run && !count_clear) ||
      (16'(bit_count) - drop_count == 16'(fifo_count) + sent_count);

`ifdef FORMAL
  always @(*) begin
    if (rst_n && reset_seen) begin
      assert (hold_ok);
      assert (gate_ok);
      assert (conserve_ok);
    end
  end
`else
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) hold_ok);
  a_gate :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) gate_ok);
  a_conserve :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) conserve_ok);
`endif

endmodule
