// Stand-in for a configurable unit: active copy, acknowledge and live status words.
`timescale 1ns / 1ps
module rbx_regs_stub #(
    parameter int                 NCFG      = 1,
    parameter int                 NSTAT     = 1,
    parameter logic [32*NCFG-1:0] CFG_RESET = '0,
    parameter logic [        7:0] TAG       = 8'h00
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                stat_rst_n,
    input  logic [ 32*NCFG-1:0] cfg_shadow,
    input  logic [ 32*NCFG-1:0] cfg_committed,
    input  logic                cfg_reload,
    input  logic                cfg_pending,
    output logic                cfg_ack,
    output logic [32*NSTAT-1:0] stat_data,
    input  logic                boundary
);

  logic [32*NCFG-1:0] active_q;
  logic [15:0] ticks_q;
  int reloads = 0;
  int acks = 0;

  // a commit that clears the enable is taken at once
  wire idle = !active_q[0] || !cfg_shadow[0];

  assign cfg_ack = rst_n & cfg_pending & !cfg_reload & (boundary | idle);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= CFG_RESET;
      ticks_q  <= '0;
    end else begin
      ticks_q <= ticks_q + 16'd1;
      if (cfg_reload) active_q <= cfg_committed;
      else if (cfg_ack) active_q <= cfg_shadow;
    end
  end

  always @(posedge clk) begin
    if (rst_n && cfg_reload) reloads <= reloads + 1;
    if (cfg_ack) acks <= acks + 1;
  end

  // Status words carry TAG in their top byte, where no reset value has a bit set, so a read that
  // gives a held unit's words, or reset values while the unit runs, is seen. In reset (stat_rst_n
  // is the unit's own reset net) they hold a pattern rather than the reset values, so that only
  // the register file's read path can give those.
  always_comb begin
    for (int k = 0; k < NSTAT; k++) begin
      stat_data[32*k+:32] = stat_rst_n ? {TAG, k[7:0] ^ active_q[23:16], ticks_q ^ active_q[15:0]} :
          {TAG, k[7:0], 16'hA5A5};
    end
  end

endmodule
