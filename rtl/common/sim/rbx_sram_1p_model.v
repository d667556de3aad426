// Simulation only, behaviour of an IHP SG13G2 single-port SRAM macro at its pins
//
// Functional pins only, no timing. MEN gates every access, WEN writes the bits selected by BM, and REN
// loads the output register (with the written word when WEN is also high). The BIST port replaces the
// functional port while BIST_EN is high. Contents start unknown.
module rbx_sram_1p_model #(
    parameter integer AW = 10,
    parameter integer DW = 32
) (
    input  wire          A_CLK,
    input  wire          A_MEN,
    input  wire          A_WEN,
    input  wire          A_REN,
    input  wire [AW-1:0] A_ADDR,
    input  wire [DW-1:0] A_DIN,
    input  wire          A_DLY,
    output wire [DW-1:0] A_DOUT,
    input  wire [DW-1:0] A_BM,
    input  wire          A_BIST_CLK,
    input  wire          A_BIST_EN,
    input  wire          A_BIST_MEN,
    input  wire          A_BIST_WEN,
    input  wire          A_BIST_REN,
    input  wire [AW-1:0] A_BIST_ADDR,
    input  wire [DW-1:0] A_BIST_DIN,
    input  wire [DW-1:0] A_BIST_BM
);

  reg [DW-1:0] sram_cells[0:(1<<AW)-1];
  reg [DW-1:0] sram_out_q;

  // port select
  wire sram_clk = A_BIST_EN ? A_BIST_CLK : A_CLK;
  wire sram_men = A_BIST_EN ? A_BIST_MEN : A_MEN;
  wire sram_wen = A_BIST_EN ? A_BIST_WEN : A_WEN;
  wire sram_ren = A_BIST_EN ? A_BIST_REN : A_REN;
  wire [AW-1:0] sram_addr = A_BIST_EN ? A_BIST_ADDR : A_ADDR;
  wire [DW-1:0] sram_din = A_BIST_EN ? A_BIST_DIN : A_DIN;
  wire [DW-1:0] sram_bm = A_BIST_EN ? A_BIST_BM : A_BM;

  wire [DW-1:0] sram_merged = (sram_cells[sram_addr] & ~sram_bm) | (sram_din & sram_bm);

  always @(posedge sram_clk) begin
    if (sram_men && sram_wen) sram_cells[sram_addr] <= sram_merged;
    if (sram_men && sram_ren) sram_out_q <= sram_wen ? sram_merged : sram_cells[sram_addr];
  end

  assign A_DOUT = sram_out_q;

  // A_DLY only trims internal timing and must be tied high.
  // verilator lint_off UNUSEDSIGNAL
  wire sram_unused = A_DLY;
  // verilator lint_on UNUSEDSIGNAL

endmodule
