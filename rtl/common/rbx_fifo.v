// Synchronous FIFO with valid/ready handshakes on both sides
//
// Storage is flops. A write is taken when in_valid and in_ready are both high, a read when out_valid and
// out_ready are both high. Both can happen in one clock, also when full.
module rbx_fifo #(
    parameter integer DEPTH = 16,
    parameter integer WIDTH = 8
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       in_valid,
    output wire                       in_ready,
    input  wire [          WIDTH-1:0] in_data,
    output wire                       out_valid,
    input  wire                       out_ready,
    output wire [          WIDTH-1:0] out_data,
    output wire [$clog2(DEPTH+1)-1:0] count,
    output wire                       full,
    output wire                       empty
);

  localparam integer PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer CNT_W = $clog2(DEPTH + 1);
  localparam integer LAST_INT = DEPTH - 1;
  localparam [PTR_W-1:0] LAST = LAST_INT[PTR_W-1:0];
  localparam [CNT_W-1:0] FULL_COUNT = DEPTH[CNT_W-1:0];

  reg     [WIDTH-1:0] fifo_mem                                       [0:DEPTH-1];
  reg     [PTR_W-1:0] fifo_wr_q;
  reg     [PTR_W-1:0] fifo_rd_q;
  reg     [CNT_W-1:0] fifo_count_q;
  integer             i;

  wire                fifo_full = (fifo_count_q == FULL_COUNT);
  wire                fifo_empty = (fifo_count_q == {CNT_W{1'b0}});
  wire                fifo_pop = out_ready & ~fifo_empty;
  wire                fifo_push = in_valid & (~fifo_full | fifo_pop);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_q    <= {PTR_W{1'b0}};
      fifo_rd_q    <= {PTR_W{1'b0}};
      fifo_count_q <= {CNT_W{1'b0}};
      for (i = 0; i < DEPTH; i = i + 1) fifo_mem[i] <= {WIDTH{1'b0}};
    end else begin
      if (fifo_push) begin
        fifo_mem[fifo_wr_q] <= in_data;
        fifo_wr_q <= (fifo_wr_q == LAST) ? {PTR_W{1'b0}} : fifo_wr_q + 1'b1;
      end

      if (fifo_pop) begin
        fifo_rd_q <= (fifo_rd_q == LAST) ? {PTR_W{1'b0}} : fifo_rd_q + 1'b1;
      end

      if (fifo_push && !fifo_pop) begin
        fifo_count_q <= fifo_count_q + 1'b1;
      end else if (fifo_pop && !fifo_push) begin
        fifo_count_q <= fifo_count_q - 1'b1;
      end
    end
  end

  assign in_ready = ~fifo_full | out_ready;
  assign out_valid = ~fifo_empty;
  assign out_data = fifo_mem[fifo_rd_q];
  assign count = fifo_count_q;
  assign full = fifo_full;
  assign empty = fifo_empty;

endmodule
