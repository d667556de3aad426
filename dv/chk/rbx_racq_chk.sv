// Bound assertions for rbx_racq
module rbx_racq_chk #(
    parameter int NSTAT = 6
) (
    input logic                clk,
    input logic                rst_n,
    input logic                cfg_reload,
    input logic                cfg_pending,
    input logic                cfg_ack,
    input logic [32*NSTAT-1:0] stat_data,
    input logic                racq_load,
    input logic                racq_done,
    input logic                racq_ok,
    input logic                evt_done,
    input logic                evt_fail,
    input logic                evt_sat
);

  // Properties wait for the first reset, because a random start state has no defined past before it.
  logic chk_reset_seen;
  initial chk_reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) chk_reset_seen <= 1'b1;

  // status bits named in the register section, words 32 to 37
  localparam logic [32*6-1:0] STAT_FIELDS = {
    32'h00ff_ffff, 32'hffff_ffff, 32'hffff_ffff, 32'h0000_3f3f, 32'h3f3f_3f3f, 32'h000f_3f37
  };

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || !chk_reset_seen); ack_needs_pending :
  assert property (cfg_ack |-> cfg_pending && !cfg_reload)
  else $error("rbx_racq_chk: cfg_ack without a pending commit or during reload");

  load_with_ok :
  assert property (racq_load |-> racq_done && racq_ok)
  else $error("rbx_racq_chk: racq_load without a good result");

  sat_sticky :
  assert property (evt_sat |=> stat_data[5])
  else $error("rbx_racq_chk: evt_sat without the sticky status bit");

  // reserved status bits read 0, and in reset every status word reads 0 and no strobe is raised
  // The first edge in reset is skipped, because the flops may not have seen the reset before it.
  // Only the first reserved-bit error is printed, because it would repeat every clock.
  logic reset_seen_q = 1'b0;
  logic reserved_seen_q = 1'b0;

  always @(posedge clk) begin
    reset_seen_q <= !rst_n;
    if ((rst_n || reset_seen_q) && (stat_data & ~STAT_FIELDS) != '0 && !reserved_seen_q) begin
      reserved_seen_q <= 1'b1;
      $error("rbx_racq_chk: reserved status bits set: %h", stat_data & ~STAT_FIELDS);
    end
    if (!rst_n && reset_seen_q && (stat_data != '0 || cfg_ack || racq_load || racq_done ||
                                   evt_done || evt_fail || evt_sat)) begin
      $error("rbx_racq_chk: status or strobe not at its reset value in reset");
    end
  end

  cover_sat :
  cover property (evt_sat);

endmodule

bind rbx_racq rbx_racq_chk #(
    .NSTAT(NSTAT)
) u_rbx_racq_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .cfg_reload (cfg_reload),
    .cfg_pending(cfg_pending),
    .cfg_ack    (cfg_ack),
    .stat_data  (stat_data),
    .racq_load  (racq_load),
    .racq_done  (racq_done),
    .racq_ok    (racq_ok),
    .evt_done   (evt_done),
    .evt_fail   (evt_fail),
    .evt_sat    (evt_sat)
);
