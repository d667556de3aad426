// Active configuration copy of one commit group
//
// The unit runs from the active copy. It takes the committed copy in the clock after either reset
// ends (cfg_reload), and the shadow copy on cfg_ack, which rises at the unit's boundary or in the
// first clock where the unit is or becomes idle, unless the unit defers it. cfg_load marks both.
module rbx_cfg_active #(
    parameter integer NCFG = 1,
    parameter [32*NCFG-1:0] CFG_RESET = {32 * NCFG{1'b0}},
    parameter integer EN_BIT = 0
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire [32*NCFG-1:0] cfg_shadow,
    input  wire [32*NCFG-1:0] cfg_committed,
    input  wire               cfg_reload,
    input  wire               cfg_pending,
    input  wire               boundary,
    input  wire               idle,
    input  wire               defer,
    output wire               cfg_ack,
    output wire               cfg_load,
    output wire [32*NCFG-1:0] cfg_active
);

  reg [32*NCFG-1:0] cfg_active_q;
  reg cfg_run_q;

  wire cfg_idle = ~cfg_active_q[EN_BIT] | ~cfg_shadow[EN_BIT] | idle;

  // cfg_run_q keeps the acknowledge low in reset and in the reload clock. A deferred commit waits
  // even for an idle unit.
  assign cfg_ack  = cfg_run_q & cfg_pending & ~cfg_reload & ~defer & (boundary | cfg_idle);
  assign cfg_load = cfg_reload | cfg_ack;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_run_q <= 1'b0;
    end else begin
      cfg_run_q <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_active_q <= CFG_RESET;
    end else if (cfg_reload) begin
      cfg_active_q <= cfg_committed;
    end else if (cfg_ack) begin
      cfg_active_q <= cfg_shadow;
    end
  end

  assign cfg_active = cfg_active_q;

endmodule
