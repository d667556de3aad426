// Soft-bit FIFO, AXI4-Stream and serial output of the telecommand demodulator
//
// A soft bit decided while bit lock is high goes to the FIFO and to tc_bit in the same clock. A bit that
// finds the FIFO full with no transfer in that clock is dropped and counted. tc_clk rises at the next
// mid-symbol after tc_bit changed and falls at the following symbol start, so tc_bit is stable around
// every rising edge.
module rbx_tcd_out #(
    parameter integer FIFO_DEPTH = 16
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            out_en,
    input  wire                            count_clear,
    input  wire                            bit_lock,
    input  wire                            soft_valid,
    input  wire [                     5:0] soft_bit,
    input  wire                            sym_half,
    output wire [                     7:0] tc_tdata,
    output wire                            tc_tvalid,
    input  wire                            tc_tready,
    output wire                            tc_bit,
    output wire                            tc_clk,
    output wire [$clog2(FIFO_DEPTH+1)-1:0] fifo_count,
    output wire [                    31:0] bit_count,
    output wire [                    15:0] drop_count,
    output wire                            evt_fifo_ovf
);

  // verilator lint_off UNUSEDPARAM
  // the include files define more names than this module uses
  `include "rbx_defs.vh"
  `include "rbx_tcd_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer SW = RBX_TCD_SOFT_W;
  localparam integer NW = RBX_TCD_DROP_W;

  wire out_take = out_en & bit_lock & soft_valid;

  // FIFO
  wire out_in_ready;
  wire [SW-1:0] out_data;
  // verilator lint_off UNUSEDSIGNAL
  // full and empty repeat what count and the handshakes already give
  wire out_full;
  wire out_empty;
  // verilator lint_on UNUSEDSIGNAL

  rbx_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(SW)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_take),
      .in_ready (out_in_ready),
      .in_data  (soft_bit),
      .out_valid(tc_tvalid),
      .out_ready(tc_tready),
      .out_data (out_data),
      .count    (fifo_count),
      .full     (out_full),
      .empty    (out_empty)
  );

  assign tc_tdata = {{(RBX_TC_TDATA_W - SW) {1'b0}}, out_data};

  // counters
  wire out_drop = out_take & ~out_in_ready;
  reg [31:0] out_bits_q;
  reg [NW-1:0] out_drops_q;
  reg out_evt_ovf_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_bits_q    <= 32'd0;
      out_drops_q   <= {NW{1'b0}};
      out_evt_ovf_q <= 1'b0;
    end else if (count_clear) begin
      out_bits_q    <= 32'd0;
      out_drops_q   <= {NW{1'b0}};
      out_evt_ovf_q <= 1'b0;
    end else begin
      out_evt_ovf_q <= out_drop;
      if (out_take) out_bits_q <= out_bits_q + 32'd1;
      if (out_drop && out_drops_q != {NW{1'b1}}) out_drops_q <= out_drops_q + 1'b1;
    end
  end

  // serial output
  reg out_bit_q;
  reg out_clk_q;
  reg out_armed_q;
  reg out_half_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_bit_q   <= 1'b0;
      out_clk_q   <= 1'b0;
      out_armed_q <= 1'b0;
      out_half_q  <= 1'b0;
    end else if (!out_en) begin
      out_bit_q   <= 1'b0;
      out_clk_q   <= 1'b0;
      out_armed_q <= 1'b0;
      out_half_q  <= 1'b0;
    end else begin
      out_half_q <= sym_half;
      if (out_take) begin
        out_bit_q   <= ~soft_bit[SW-1];
        out_armed_q <= 1'b1;
      end else if (out_armed_q && sym_half && !out_half_q) begin
        out_clk_q   <= 1'b1;
        out_armed_q <= 1'b0;
      end else if (out_clk_q && !sym_half) begin
        out_clk_q <= 1'b0;
      end
    end
  end

  assign tc_bit       = out_bit_q;
  assign tc_clk       = out_clk_q;
  assign bit_count    = out_bits_q;
  assign drop_count   = out_drops_q;
  assign evt_fifo_ovf = out_evt_ovf_q;

endmodule
