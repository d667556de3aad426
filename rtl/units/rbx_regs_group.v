// One commit group of the register file: shadow, committed copy and pending bit.
//
// Software writes the shadow, a COMMIT write raises pending, and the unit's acknowledge copies
// the shadow into the committed copy and drops pending on the same edge. A core reset cancels
// pending but leaves both copies alone. With PRESENT = 0 the group is tied to its reset values.
// The unit reads pending through both domains' live flops, so that a reset of either domain
// reaches it only at a clock edge. While stat_live is low the status words read STAT_RESET.
module rbx_regs_group #(
    parameter integer               NCFG      = 1,
    parameter integer               NSTAT     = 1,
    parameter         [32*NCFG-1:0] CFG_RESET = {32 * NCFG{1'b0}},
    parameter         [32*NSTAT-1:0] STAT_RESET = {32 * NSTAT{1'b0}},
    parameter                       PRESENT   = 1'b1
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                core_live,
    input  wire                apb_live,
    input  wire                stat_live,
    input  wire                wr_en,
    input  wire [         4:0] wr_index,
    input  wire [        31:0] wr_data,
    input  wire                commit_set,
    input  wire [         4:0] rd_index,
    output reg  [        31:0] rd_cfg_data,
    output reg  [        31:0] rd_stat_data,
    output wire                cfg_index_valid,
    output wire                stat_index_valid,
    output wire [ 32*NCFG-1:0] cfg_shadow,
    output wire [ 32*NCFG-1:0] cfg_committed,
    output wire                cfg_pending,
    input  wire                cfg_ack,
    input  wire [32*NSTAT-1:0] stat_data
);

  localparam integer WORD_W = 32;

  integer k;
  // The valid flags take the index of the request on the bus, the read muxes the registered one.
  assign cfg_index_valid  = PRESENT && ({27'd0, wr_index} < NCFG);
  assign stat_index_valid = PRESENT && ({27'd0, wr_index} < NSTAT);

  // The unit's registers change through its reset's clear pins, so the first clock of a reset
  // reads the reset values from constants, selected by a live flop that falls on the same edge.
  wire [32*NSTAT-1:0] stat_word = stat_live ? stat_data : STAT_RESET;

  // read muxes, as AND-OR trees of one-hot selects
  always @(*) begin
    rd_cfg_data  = {WORD_W{1'b0}};
    rd_stat_data = {WORD_W{1'b0}};
    for (k = 0; k < NCFG; k = k + 1) begin
      rd_cfg_data = rd_cfg_data | ({WORD_W{rd_index == k[4:0]}} & cfg_shadow[WORD_W*k+:WORD_W]);
    end
    for (k = 0; k < NSTAT; k = k + 1) begin
      rd_stat_data = rd_stat_data | ({WORD_W{rd_index == k[4:0]}} & stat_word[WORD_W*k+:WORD_W]);
    end
  end

  generate
    if (PRESENT) begin : g_present
      reg  [32*NCFG-1:0] shadow_q;
      reg  [32*NCFG-1:0] committed_q;
      reg                pending_q;

      wire               pending_live = pending_q & core_live & apb_live;
      wire               take = pending_live & cfg_ack;

      // shadow words
      genvar w;
      for (w = 0; w < NCFG; w = w + 1) begin : g_word
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            shadow_q[WORD_W*w+:WORD_W] <= CFG_RESET[WORD_W*w+:WORD_W];
          end else if (wr_en && wr_index == w) begin
            shadow_q[WORD_W*w+:WORD_W] <= wr_data;
          end
        end
      end

      // committed copy
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          committed_q <= CFG_RESET;
        end else if (take) begin
          committed_q <= shadow_q;
        end
      end

      // A COMMIT write that finds the group already pending adds nothing, even in the clock of
      // the acknowledge, because the shadow cannot have changed while pending was high.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pending_q <= 1'b0;
        end else begin
          pending_q <= core_live & ((pending_live & ~take) | (commit_set & ~pending_live));
        end
      end

      assign cfg_shadow    = shadow_q;
      assign cfg_committed = committed_q;
      assign cfg_pending   = pending_live;
    end else begin : g_absent
      // verilator lint_off UNUSEDSIGNAL
      // an absent group ignores its write, commit and acknowledge inputs
      wire unused_inputs = &{
        1'b0, clk, rst_n, core_live, apb_live, wr_en, wr_index, wr_data, commit_set, cfg_ack
      };
      // verilator lint_on UNUSEDSIGNAL

      assign cfg_shadow    = CFG_RESET;
      assign cfg_committed = CFG_RESET;
      assign cfg_pending   = 1'b0;
    end
  endgenerate

endmodule
