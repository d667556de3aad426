// Proof harness of one commit group and the reset control, with both channels' reset flops
module fv_commit (
    input logic        clk,
    input logic        rst_n,
    input logic        presetn,
    input logic        wr_en,
    input logic [ 4:0] wr_index,
    input logic [31:0] wr_data,
    input logic        commit_set,
    input logic        boundary,
    input logic        idle,
    input logic        defer,
    input logic [ 1:0] chan_hold
);

  localparam integer NCFG = 2;

  logic core_rst_n;
  logic apb_rst_n;
  logic core_live;
  logic apb_live;
  logic [1:0] chan_live;
  logic [1:0] chan_rst_n;
  logic cfg_reload;
  logic [32*NCFG-1:0] cfg_shadow;
  logic [32*NCFG-1:0] cfg_committed;
  logic [32*NCFG-1:0] cfg_active;
  logic cfg_pending;
  logic cfg_ack;
  logic cfg_load;

  logic first = 1'b1;
  always @(posedge clk) first <= 1'b0;
  always @(*) if (first) assume (!rst_n && !presetn);

  rbx_rst_ctrl u_rst (
      .clk       (clk),
      .rst_n     (rst_n),
      .presetn   (presetn),
      .chan_hold (chan_hold),
      .core_rst_n(core_rst_n),
      .apb_rst_n (apb_rst_n),
      .core_live (core_live),
      .apb_live  (apb_live),
      .chan_live (chan_live),
      .cfg_reload(cfg_reload)
  );

  // each channel's reset flop, as the receiver channels have it
  for (genvar c = 0; c < 2; c++) begin : g_chan_rst
    rbx_chan_rst u_chan_rst (
        .clk        (clk),
        .rst_n      (core_rst_n),
        .hold       (chan_hold[c]),
        .chan_rst_n (chan_rst_n[c]),
        .chan_held  (),
        .chan_reload()
    );
  end

  rbx_regs_group #(
      .NCFG (NCFG),
      .NSTAT(1)
  ) u_group (
      .clk             (clk),
      .rst_n           (apb_rst_n),
      .core_live       (core_live),
      .apb_live        (apb_live),
      .stat_live       (core_live),
      .wr_en           (wr_en),
      .wr_index        (wr_index),
      .wr_data         (wr_data),
      .commit_set      (commit_set),
      .rd_index        (5'd0),
      .rd_cfg_data     (),
      .rd_stat_data    (),
      .cfg_index_valid (),
      .stat_index_valid(),
      .cfg_shadow      (cfg_shadow),
      .cfg_committed   (cfg_committed),
      .cfg_pending     (cfg_pending),
      .cfg_ack         (cfg_ack),
      .stat_data       (32'd0)
  );

  rbx_cfg_active #(
      .NCFG(NCFG)
  ) u_active (
      .clk          (clk),
      .rst_n        (core_rst_n),
      .cfg_shadow   (cfg_shadow),
      .cfg_committed(cfg_committed),
      .cfg_reload   (cfg_reload),
      .cfg_pending  (cfg_pending),
      .boundary     (boundary),
      .idle         (idle),
      .defer        (defer),
      .cfg_ack      (cfg_ack),
      .cfg_load     (cfg_load),
      .cfg_active   (cfg_active)
  );

  rbx_commit_props #(
      .NCFG(NCFG)
  ) u_props (
      .clk          (clk),
      .apb_rst_n    (apb_rst_n),
      .core_rst_n   (core_rst_n),
      .cfg_reload   (cfg_reload),
      .commit_set   (commit_set),
      .wr_en        (wr_en),
      .boundary     (boundary),
      .idle         (idle),
      .defer        (defer),
      .cfg_shadow   (cfg_shadow),
      .cfg_committed(cfg_committed),
      .cfg_pending  (cfg_pending),
      .cfg_ack      (cfg_ack),
      .cfg_active   (cfg_active)
  );

  rbx_live_props u_live_props (
      .clk       (clk),
      .core_rst_n(core_rst_n),
      .apb_rst_n (apb_rst_n),
      .core_live (core_live),
      .apb_live  (apb_live),
      .chan_rst_n(chan_rst_n),
      .chan_live (chan_live)
  );

endmodule
