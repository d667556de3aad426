// Proof harness of rbx_fifo at depth 4
module fv_fifo (
    input logic       clk,
    input logic       rst_n,
    input logic       in_valid,
    input logic [7:0] in_data,
    input logic       out_ready
);

  localparam integer DEPTH = 4;

  logic in_ready;
  logic out_valid;
  logic full;
  logic empty;
  logic [7:0] out_data;
  logic [2:0] count;
  // no reset and no initial value: an arbitrary constant in the proof
  logic [7:0] track_index;
  always @(posedge clk) track_index <= track_index;

  logic first = 1'b1;
  always @(posedge clk) first <= 1'b0;
  always @(*) if (first) assume (!rst_n);

  rbx_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(8)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count),
      .full     (full),
      .empty    (empty)
  );

  rbx_fifo_props #(
      .DEPTH(DEPTH),
      .WIDTH(8)
  ) u_props (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .in_ready   (in_ready),
      .in_data    (in_data),
      .out_valid  (out_valid),
      .out_ready  (out_ready),
      .out_data   (out_data),
      .count      (count),
      .full       (full),
      .empty      (empty),
      .track_index(track_index)
  );

endmodule
