// Carrier PLL active configuration copy and commit handshake
module rbx_cpll_cfg #(
    parameter integer NCFG = 24
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire [32*NCFG-1:0] cfg_shadow,
    input  wire [32*NCFG-1:0] cfg_committed,
    input  wire               cfg_reload,
    input  wire               cfg_pending,
    input  wire               boundary,
    output wire               cfg_ack,
    output wire [32*NCFG-1:0] cfg_active
);

  // verilator lint_off UNUSEDPARAM
  // shared include, this module uses only some of its fields
  `include "rbx_cpll_regs.vh"
  // verilator lint_on UNUSEDPARAM

  reg  [32*NCFG-1:0] cfg_active_q;
  reg                cfg_run_q;

  wire               cfg_active_en = cfg_active_q[32*RBX_CPLL_W_CTRL+RBX_CPLL_CTRL_EN];
  wire               cfg_shadow_en = cfg_shadow[32*RBX_CPLL_W_CTRL+RBX_CPLL_CTRL_EN];
  wire               cfg_idle = ~cfg_active_en | ~cfg_shadow_en;

  // cfg_run_q keeps the acknowledge low in reset and in the reload clock
  assign cfg_ack = cfg_run_q & cfg_pending & ~cfg_reload & (boundary | cfg_idle);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_run_q <= 1'b0;
    end else begin
      cfg_run_q <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_active_q <= RBX_CPLL_CFG_RESET;
    end else if (cfg_reload) begin
      cfg_active_q <= cfg_committed;
    end else if (cfg_ack) begin
      cfg_active_q <= cfg_shadow;
    end
  end

  assign cfg_active = cfg_active_q;

endmodule
