// Proof harness of the reference selection, with free locks, policy words, commits and reloads
module fv_refsel (
    input logic        clk,
    input logic        rst_n,
    input logic [31:0] cfg_shadow,
    input logic [31:0] cfg_committed,
    input logic        cfg_reload,
    input logic        cfg_pending,
    input logic        lock0,
    input logic        lock1
);

  logic        cfg_ack;
  logic [63:0] stat_data;
  logic        ref_sel;
  logic        ref_change;
  logic        evt_change;

  logic first = 1'b1;
  always @(posedge clk) first <= 1'b0;
  always @(*) if (first) assume (!rst_n);

  // the register file refuses MODE 3 and keeps the old word
  always @(*) begin
    assume (cfg_shadow[1:0] != 2'd3);
    assume (cfg_committed[1:0] != 2'd3);
  end

  rbx_refsel #(
      .NCFG (1),
      .NSTAT(2)
  ) u_refsel (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_shadow   (cfg_shadow),
      .cfg_committed(cfg_committed),
      .cfg_reload   (cfg_reload),
      .cfg_pending  (cfg_pending),
      .cfg_ack      (cfg_ack),
      .stat_data    (stat_data),
      .lock0        (lock0),
      .lock1        (lock1),
      .ref_sel      (ref_sel),
      .ref_change   (ref_change),
      .evt_change   (evt_change)
  );

  rbx_refsel_props u_props (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_shadow   (cfg_shadow),
      .cfg_committed(cfg_committed),
      .cfg_reload   (cfg_reload),
      .cfg_ack      (cfg_ack),
      .lock0        (lock0),
      .lock1        (lock1),
      .ref_sel      (ref_sel),
      .ref_change   (ref_change),
      .evt_change   (evt_change),
      .stat_data    (stat_data)
  );

  // induction invariants: the checker's policy is the unit's
  always @(*) begin
    if (rst_n && !first) begin
      assert (u_props.mode == u_refsel.ref_mode);
      assert (u_props.pref == u_refsel.ref_pref);
      assert (u_refsel.ref_mode != 2'd3);
    end
  end

endmodule
