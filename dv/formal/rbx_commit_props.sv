// Commit path properties: register-file group against the unit's active copy
//
// Out of both resets and outside the reload clock the unit runs with exactly the committed
// words. Each copy changes only on its own strobe, pending rises only on a commit request and
// falls on the edge of the acknowledge, and an idle unit takes a pending commit at once unless it
// defers it. A reload finds either the core just out of reset or the reset configuration
// committed, which the turnaround proof assumes.
module rbx_commit_props #(
    parameter integer NCFG = 2,
    parameter [32*NCFG-1:0] CFG_RESET = {32 * NCFG{1'b0}}
) (
    input logic               clk,
    input logic               apb_rst_n,
    input logic               core_rst_n,
    input logic               cfg_reload,
    input logic               commit_set,
    input logic               wr_en,
    input logic               boundary,
    input logic               idle,
    input logic               defer,
    input logic [32*NCFG-1:0] cfg_shadow,
    input logic [32*NCFG-1:0] cfg_committed,
    input logic               cfg_pending,
    input logic               cfg_ack,
    input logic [32*NCFG-1:0] cfg_active
);

  logic [32*NCFG-1:0] active_last;
  logic [32*NCFG-1:0] committed_last;
  logic pending_last;
  logic take_last;
  logic load_last;
  logic request_last;
  logic idle_last;
  logic both_last;
  logic core_last;

  wire both_run = apb_rst_n & core_rst_n;
  wire unit_idle = (idle | ~cfg_active[0] | ~cfg_shadow[0] | boundary) & ~defer;

  always_ff @(posedge clk) begin
    active_last <= cfg_active;
    committed_last <= cfg_committed;
    pending_last <= cfg_pending;
    take_last <= cfg_ack;
    load_last <= cfg_reload | cfg_ack;
    request_last <= commit_set;
    idle_last <= cfg_pending & unit_idle & ~cfg_reload;
    both_last <= both_run;
    core_last <= core_rst_n;
  end

  logic agree_ok;
  logic active_ok;
  logic committed_ok;
  logic pending_ok;
  logic progress_ok;
  logic write_ok;
  logic reload_ok;
  logic clear_ok;

  assign agree_ok = !(both_run && !cfg_reload) || (cfg_active == cfg_committed);
  assign active_ok = !(both_run && both_last) || load_last || (cfg_active == active_last);
  assign committed_ok = !(both_run && both_last) || take_last || (cfg_committed == committed_last);
  assign pending_ok = !(both_run && both_last && cfg_pending && !pending_last) || request_last;
  assign progress_ok = !(both_run && both_last && idle_last) || !cfg_pending;
  assign write_ok = !(wr_en && cfg_pending);
  assign clear_ok = !(both_run && both_last && take_last) || !cfg_pending;
  assign reload_ok = !cfg_reload || (core_rst_n && !core_last) || (cfg_committed == CFG_RESET);

`ifdef FORMAL
  always @(*) begin
    assume (write_ok);
    if (both_run) begin
      assert (agree_ok);
      assert (active_ok);
      assert (committed_ok);
      assert (pending_ok);
      assert (progress_ok);
      assert (clear_ok);
    end
    if (apb_rst_n || core_rst_n) assert (reload_ok);
  end
`else
  a_agree :
  assert property (@(posedge clk) disable iff (!both_run) agree_ok);
  a_active :
  assert property (@(posedge clk) disable iff (!both_run) active_ok);
  a_committed :
  assert property (@(posedge clk) disable iff (!both_run) committed_ok);
  a_pending :
  assert property (@(posedge clk) disable iff (!both_run) pending_ok);
  a_progress :
  assert property (@(posedge clk) disable iff (!both_run) progress_ok);
  a_write :
  assert property (@(posedge clk) write_ok);
  a_clear :
  assert property (@(posedge clk) disable iff (!both_run) clear_ok);
  a_reload :
  assert property (@(posedge clk) disable iff (!(apb_rst_n || core_rst_n)) reload_ok);
`endif

endmodule
