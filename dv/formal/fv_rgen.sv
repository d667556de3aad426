// Proof harness of chip regeneration: code NCO and generator, regenerative turnaround, free inputs
module fv_rgen (
    input logic         clk,
    input logic         rst_n,
    input logic         gen_en,
    input logic [ 39:0] gen_freq,
    input logic         gen_composite,
    input logic [  2:0] gen_rclk_sel,
    input logic [ 41:0] gen_len,
    input logic [ 47:0] gen_weight,
    input logic [383:0] gen_seq,
    input logic         gen_load_req,
    input logic         gen_load_cancel,
    input logic [ 35:0] gen_load_phase,
    input logic         code_lock,
    input logic [ 63:0] cfg_shadow,
    input logic [ 63:0] cfg_committed,
    input logic         cfg_reload,
    input logic         cfg_pending
);

  `include "rbx_rgen_regs.vh"

  logic [39:0] code_phase;
  logic        chip_end;
  logic        chip_prev;
  logic        chip;
  logic        chip_next;
  logic [35:0] comp_phase;
  logic [47:0] code_count;
  logic        load_pending;
  logic        load_done;
  logic        cfg_ack;
  logic [95:0] stat_data;
  logic [11:0] rng_data;
  logic        rng_enable;
  logic [47:0] rgen_chip_count;

  logic        first = 1'b1;
  always @(posedge clk) first <= 1'b0;
  always @(*) if (first) assume (!rst_n);

  // code lock only while the code NCO runs, as the DLL's tracking state implies
  always @(*) assume (!code_lock || gen_en);

  rbx_rdll_gen u_gen (
      .clk             (clk),
      .rst_n           (rst_n),
      .gen_en          (gen_en),
      .gen_freq        (gen_freq),
      .gen_composite   (gen_composite),
      .gen_rclk_sel    (gen_rclk_sel),
      .gen_len         (gen_len),
      .gen_weight      (gen_weight),
      .gen_seq         (gen_seq),
      .gen_load_req    (gen_load_req),
      .gen_load_cancel (gen_load_cancel),
      .gen_load_phase  (gen_load_phase),
      .gen_phase       (code_phase),
      .gen_chip_end    (chip_end),
      .gen_chip_prev   (chip_prev),
      .gen_chip        (chip),
      .gen_chip_next   (chip_next),
      .gen_comp_phase  (comp_phase),
      .gen_chip_count  (code_count),
      .gen_load_pending(load_pending),
      .gen_load_done   (load_done)
  );

  rbx_rgen #(
      .BUILD(0),
      .NCFG (RBX_RGEN_NCFG),
      .NSTAT(RBX_RGEN_NSTAT)
  ) u_rgen (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_shadow     (cfg_shadow),
      .cfg_committed  (cfg_committed),
      .cfg_reload     (cfg_reload),
      .cfg_pending    (cfg_pending),
      .cfg_ack        (cfg_ack),
      .stat_data      (stat_data),
      .rdll_code_phase(code_phase),
      .rdll_code_freq (gen_freq),
      .rdll_chip      (chip),
      .rdll_chip_next (chip_next),
      .rdll_chip_end  (chip_end),
      .rdll_code_lock (code_lock),
      .cpll_lock      (1'b0),
      .wo_valid       (1'b0),
      .wo_i           (16'd0),
      .wo_q           (16'd0),
      .rng_data       (rng_data),
      .rng_enable     (rng_enable),
      .rgen_chip_count(rgen_chip_count)
  );

  rbx_rgen_props #(
      .LAT (RBX_RGEN_LAT),
      .FULL(RBX_RGEN_FULL),
      .LEN (RBX_RGEN_EDGE_LEN)
  ) u_props (
      .clk            (clk),
      .rst_n          (rst_n),
      .rdll_code_phase(code_phase),
      .rdll_code_freq (gen_freq),
      .rdll_chip      (chip),
      .rdll_chip_end  (chip_end),
      .rdll_code_lock (code_lock),
      .rgen_enabled   (stat_data[32*RBX_RGEN_S_STATE+RBX_RGEN_STATE_EN]),
      .rng_data       (rng_data),
      .rng_enable     (rng_enable),
      .rgen_chip_count(rgen_chip_count)
  );

endmodule
