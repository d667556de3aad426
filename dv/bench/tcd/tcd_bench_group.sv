// Register file stand-in for one commit group: shadow, committed copy and the commit handshake

// verilator lint_off BLKSEQ
// verilator lint_off PROCASSINIT
// verilator lint_off SYNCASYNCNET
// The request counter is written by the test's task in order from its declared start, and the
// stand-in resets asynchronously like the register file.

module tcd_bench_group #(
    parameter int NCFG = 16
) (
    input  logic                   clk,
    input  logic                   rst_n,
    output logic [32*NCFG-1:0]     cfg_shadow,
    output logic [32*NCFG-1:0]     cfg_committed,
    output logic                   cfg_pending,
    input  logic                   cfg_ack
);

  logic [32*NCFG-1:0] next_shadow = '0;
  int unsigned requested = 0;
  int unsigned taken = 0;

  initial begin
    cfg_shadow = '0;
    cfg_committed = '0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_pending <= 1'b0;
      taken <= requested;
    end else if (requested != taken) begin
      cfg_shadow  <= next_shadow;
      cfg_pending <= 1'b1;
      taken <= requested;
    end else if (cfg_pending && cfg_ack) begin
      cfg_committed <= cfg_shadow;
      cfg_pending   <= 1'b0;
    end
  end

  // Returns the clocks waited for the unit to take the words, or -1 past the limit.
  task automatic commit(input logic [32*NCFG-1:0] words, input int limit, output int waited);
    next_shadow = words;
    requested++;
    repeat (2) @(posedge clk);
    waited = 0;
    while (cfg_pending && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (cfg_pending) waited = -1;
  endtask

endmodule
