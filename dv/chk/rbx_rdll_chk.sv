// Bound assertions for rbx_rdll
module rbx_rdll_chk (
    input logic clk,
    input logic rst_n,
    input logic cfg_reload,
    input logic cfg_pending,
    input logic cfg_ack,
    input logic rdll_chip_end,
    input logic rdll_fold_valid,
    input logic rdll_code_lock,
    input logic evt_lock,
    input logic evt_loss,
    input logic evt_sat
);

  // Properties wait for the first reset, because a random start state has no defined past before it.
  logic chk_reset_seen;
  initial chk_reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) chk_reset_seen <= 1'b1;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || !chk_reset_seen);

  // commit handshake
  ack_needs_pending :
  assert property (cfg_ack |-> cfg_pending && !cfg_reload)
  else $error("rbx_rdll_chk: cfg_ack without a pending commit or during reload");

  // The first edge in reset is skipped, because the flops may not have seen the reset before it.
  logic reset_seen_q = 1'b0;

  always @(posedge clk) begin
    reset_seen_q <= !rst_n;
    if (!rst_n && reset_seen_q && cfg_ack) $error("rbx_rdll_chk: cfg_ack in reset");
    if (!rst_n && reset_seen_q && (rdll_chip_end || rdll_fold_valid || rdll_code_lock ||
                                   evt_lock || evt_loss || evt_sat)) begin
      $error("rbx_rdll_chk: strobe, lock or event in reset");
    end
  end

  cover_ack :
  cover property (cfg_ack);

endmodule

bind rbx_rdll rbx_rdll_chk u_rbx_rdll_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .cfg_reload     (cfg_reload),
    .cfg_pending    (cfg_pending),
    .cfg_ack        (cfg_ack),
    .rdll_chip_end  (rdll_chip_end),
    .rdll_fold_valid(rdll_fold_valid),
    .rdll_code_lock (rdll_code_lock),
    .evt_lock       (evt_lock),
    .evt_loss       (evt_loss),
    .evt_sat        (evt_sat)
);
