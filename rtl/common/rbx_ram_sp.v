// Single-port RAM with one clock of read latency
//
// Arrays of up to 4096 bits are flops. Larger arrays use IHP SG13G2 single-port macros, the smallest depth
// that holds DEPTH, tiled side by side to cover WIDTH. Reads return the word at addr one clock after ce,
// and a write also returns the written word.
module rbx_ram_sp #(
    parameter integer DEPTH = 1024,
    parameter integer WIDTH = 32
) (
    input  wire                     clk,
    input  wire                     ce,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

  localparam integer AW = $clog2(DEPTH);
  localparam integer BITS = DEPTH * WIDTH;

  // macro shape for large arrays
  localparam integer MACRO_AW = (DEPTH <= 256) ? 8 : (DEPTH <= 512) ? 9 : (DEPTH <= 1024) ? 10 : (DEPTH <= 2048) ? 11 : 12;
  localparam integer MACRO_W = (MACRO_AW == 11) ? 64 : (MACRO_AW == 12) ? 16 : 32;
  localparam integer TILES = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam integer PAD_W = TILES * MACRO_W;

  generate
    if (BITS <= 4096) begin : g_flops
      reg [WIDTH-1:0] ram_mem  [0:DEPTH-1];
      reg [WIDTH-1:0] ram_rd_q;

      // Storage and read register are datapath only, so they carry no reset.
      always @(posedge clk) begin
        if (ce) begin
          if (we) begin
            ram_mem[addr] <= wdata;
            ram_rd_q      <= wdata;
          end else begin
            ram_rd_q <= ram_mem[addr];
          end
        end
      end

      assign rdata = ram_rd_q;
    end else begin : g_macro
      wire [PAD_W-1:0] ram_din = {{(PAD_W - WIDTH) {1'b0}}, wdata};
      // verilator lint_off UNUSEDSIGNAL
      // padding columns of the last macro are never read
      wire [PAD_W-1:0] ram_dout;
      // verilator lint_on UNUSEDSIGNAL
      wire [MACRO_AW-1:0] ram_addr = {{(MACRO_AW - AW) {1'b0}}, addr};
      genvar t;

      for (t = 0; t < TILES; t = t + 1) begin : g_tile
        if (MACRO_AW == 8) begin : g_256x32
          RM_IHPSG13_1P_256x32_c2_bm_bist u_macro (
              .A_CLK(clk),
              .A_MEN(ce),
              .A_WEN(we),
              .A_REN(1'b1),
              .A_ADDR(ram_addr),
              .A_DIN(ram_din[t*MACRO_W+:MACRO_W]),
              .A_DLY(1'b1),
              .A_DOUT(ram_dout[t*MACRO_W+:MACRO_W]),
              .A_BM({MACRO_W{1'b1}}),
              .A_BIST_CLK(1'b0),
              .A_BIST_EN(1'b0),
              .A_BIST_MEN(1'b0),
              .A_BIST_WEN(1'b0),
              .A_BIST_REN(1'b0),
              .A_BIST_ADDR({MACRO_AW{1'b0}}),
              .A_BIST_DIN({MACRO_W{1'b0}}),
              .A_BIST_BM({MACRO_W{1'b0}})
          );
        end else if (MACRO_AW == 9) begin : g_512x32
          RM_IHPSG13_1P_512x32_c2_bm_bist u_macro (
              .A_CLK(clk),
              .A_MEN(ce),
              .A_WEN(we),
              .A_REN(1'b1),
              .A_ADDR(ram_addr),
              .A_DIN(ram_din[t*MACRO_W+:MACRO_W]),
              .A_DLY(1'b1),
              .A_DOUT(ram_dout[t*MACRO_W+:MACRO_W]),
              .A_BM({MACRO_W{1'b1}}),
              .A_BIST_CLK(1'b0),
              .A_BIST_EN(1'b0),
              .A_BIST_MEN(1'b0),
              .A_BIST_WEN(1'b0),
              .A_BIST_REN(1'b0),
              .A_BIST_ADDR({MACRO_AW{1'b0}}),
              .A_BIST_DIN({MACRO_W{1'b0}}),
              .A_BIST_BM({MACRO_W{1'b0}})
          );
        end else if (MACRO_AW == 10) begin : g_1024x32
          RM_IHPSG13_1P_1024x32_c2_bm_bist u_macro (
              .A_CLK(clk),
              .A_MEN(ce),
              .A_WEN(we),
              .A_REN(1'b1),
              .A_ADDR(ram_addr),
              .A_DIN(ram_din[t*MACRO_W+:MACRO_W]),
              .A_DLY(1'b1),
              .A_DOUT(ram_dout[t*MACRO_W+:MACRO_W]),
              .A_BM({MACRO_W{1'b1}}),
              .A_BIST_CLK(1'b0),
              .A_BIST_EN(1'b0),
              .A_BIST_MEN(1'b0),
              .A_BIST_WEN(1'b0),
              .A_BIST_REN(1'b0),
              .A_BIST_ADDR({MACRO_AW{1'b0}}),
              .A_BIST_DIN({MACRO_W{1'b0}}),
              .A_BIST_BM({MACRO_W{1'b0}})
          );
        end else if (MACRO_AW == 11) begin : g_2048x64
          RM_IHPSG13_1P_2048x64_c2_bm_bist u_macro (
              .A_CLK(clk),
              .A_MEN(ce),
              .A_WEN(we),
              .A_REN(1'b1),
              .A_ADDR(ram_addr),
              .A_DIN(ram_din[t*MACRO_W+:MACRO_W]),
              .A_DLY(1'b1),
              .A_DOUT(ram_dout[t*MACRO_W+:MACRO_W]),
              .A_BM({MACRO_W{1'b1}}),
              .A_BIST_CLK(1'b0),
              .A_BIST_EN(1'b0),
              .A_BIST_MEN(1'b0),
              .A_BIST_WEN(1'b0),
              .A_BIST_REN(1'b0),
              .A_BIST_ADDR({MACRO_AW{1'b0}}),
              .A_BIST_DIN({MACRO_W{1'b0}}),
              .A_BIST_BM({MACRO_W{1'b0}})
          );
        end else begin : g_4096x16
          RM_IHPSG13_1P_4096x16_c3_bm_bist u_macro (
              .A_CLK(clk),
              .A_MEN(ce),
              .A_WEN(we),
              .A_REN(1'b1),
              .A_ADDR(ram_addr),
              .A_DIN(ram_din[t*MACRO_W+:MACRO_W]),
              .A_DLY(1'b1),
              .A_DOUT(ram_dout[t*MACRO_W+:MACRO_W]),
              .A_BM({MACRO_W{1'b1}}),
              .A_BIST_CLK(1'b0),
              .A_BIST_EN(1'b0),
              .A_BIST_MEN(1'b0),
              .A_BIST_WEN(1'b0),
              .A_BIST_REN(1'b0),
              .A_BIST_ADDR({MACRO_AW{1'b0}}),
              .A_BIST_DIN({MACRO_W{1'b0}}),
              .A_BIST_BM({MACRO_W{1'b0}})
          );
        end
      end

      assign rdata = ram_dout[WIDTH-1:0];
    end
  endgenerate

endmodule
