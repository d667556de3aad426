// FIFO properties: count, flags, and every word out once and in order
//
// The checker numbers pushes and pops from reset and records the word of push number
// track_index. The pop with the same number must return it. A proof takes track_index as an
// arbitrary constant, and a simulation drives it at random.
module rbx_fifo_props #(
    parameter integer DEPTH = 16,
    parameter integer WIDTH = 8
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       in_valid,
    input logic                       in_ready,
    input logic [          WIDTH-1:0] in_data,
    input logic                       out_valid,
    input logic                       out_ready,
    input logic [          WIDTH-1:0] out_data,
    input logic [$clog2(DEPTH+1)-1:0] count,
    input logic                       full,
    input logic                       empty,
    input logic [                7:0] track_index
);

  logic push;
  logic pop;
  logic [7:0] push_count;
  logic [7:0] pop_count;
  logic [WIDTH-1:0] track_data;
  logic track_seen;

  assign push = in_valid & in_ready;
  assign pop  = out_valid & out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_count <= '0;
      pop_count  <= '0;
      track_seen <= 1'b0;
      track_data <= '0;
    end else begin
      if (push) push_count <= push_count + 8'd1;
      if (pop) pop_count <= pop_count + 8'd1;
      if (push && push_count == track_index) begin
        track_seen <= 1'b1;
        track_data <= in_data;
      end
    end
  end

  logic count_ok;
  logic flags_ok;
  logic order_ok;

  assign count_ok = (count <= DEPTH) && (8'(count) == 8'(push_count - pop_count));
  assign flags_ok = (out_valid == (count != 0)) && (empty == (count == 0)) &&
      (full == (count == DEPTH)) && (in_ready == ((count < DEPTH) || out_ready));
  assign order_ok = !(pop && pop_count == track_index) || (track_seen && out_data == track_data);

`ifdef FORMAL
  always @(*) begin
    if (rst_n) begin
      assert (count_ok);
      assert (flags_ok);
      assert (order_ok);
    end
  end
`else
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) count_ok);
  a_flags :
  assert property (@(posedge clk) disable iff (!rst_n) flags_ok);
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) order_ok);
`endif

endmodule
