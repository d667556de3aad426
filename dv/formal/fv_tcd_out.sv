// Proof harness of the telecommand output stage, with a 4-entry queue, free decisions, lock, nominal word and TREADY
module fv_tcd_out (
    input logic        clk,
    input logic        rst_n,
    input logic        out_en,
    input logic        count_clear,
    input logic        bit_lock,
    input logic        soft_valid,
    input logic [ 5:0] soft_bit,
    input logic        sym_half,
    input logic [39:0] sym_nominal,
    input logic        tc_tready
);

  logic [ 7:0] tc_tdata;
  logic        tc_tvalid;
  logic        tc_bit;
  logic        tc_clk;
  logic [ 2:0] fifo_count;
  logic [31:0] bit_count;
  logic [15:0] drop_count;
  logic        evt_fifo_ovf;

  logic first = 1'b1;
  always @(posedge clk) first <= 1'b0;
  always @(*) if (first) assume (!rst_n);

  // the unit clears its counters while disabled, and runs only while enabled
  always @(*) assume (!(out_en && count_clear));

  rbx_tcd_out #(
      .FIFO_DEPTH(4)
  ) u_out (
      .clk         (clk),
      .rst_n       (rst_n),
      .chan_rst_n  (rst_n),
      .hold        (1'b0),
      .out_en      (out_en),
      .count_clear (count_clear),
      .bit_lock    (bit_lock),
      .soft_valid  (soft_valid),
      .soft_bit    (soft_bit),
      .sym_half    (sym_half),
      .sym_nominal (sym_nominal),
      .tc_tdata    (tc_tdata),
      .tc_tvalid   (tc_tvalid),
      .tc_tready   (tc_tready),
      .tc_bit      (tc_bit),
      .tc_clk      (tc_clk),
      .fifo_count  (fifo_count),
      .bit_count   (bit_count),
      .drop_count  (drop_count),
      .evt_fifo_ovf(evt_fifo_ovf)
  );

  rbx_tcd_out_props #(
      .COUNT_W(3)
  ) u_props (
      .clk       (clk),
      .rst_n     (rst_n),
      .out_en     (out_en),
      .count_clear(count_clear),
      .bit_lock  (bit_lock),
      .soft_valid(soft_valid),
      .tc_tdata  (tc_tdata),
      .tc_tvalid (tc_tvalid),
      .tc_tready (tc_tready),
      .fifo_count(fifo_count),
      .bit_count (bit_count),
      .drop_count(drop_count)
  );

endmodule
