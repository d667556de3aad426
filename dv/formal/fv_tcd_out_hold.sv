// Proof harness of the telecommand output stage under a free channel reset, wired as in rbx_rx
module fv_tcd_out_hold (
    input logic       clk,
    input logic       rst_n,
    input logic       hold,
    input logic       out_en,
    input logic       count_clear,
    input logic       bit_lock,
    input logic       soft_valid,
    input logic [5:0] soft_bit,
    input logic       sym_half,
    input logic       tc_tready
);

  logic [ 7:0] tc_tdata;
  logic        tc_tvalid;
  logic        tc_bit;
  logic        tc_clk;
  logic [ 2:0] fifo_count;
  logic [31:0] bit_count;
  logic [15:0] drop_count;
  logic        evt_fifo_ovf;

  wire chan_rst_n = rst_n & ~hold;

  logic first = 1'b1;
  always @(posedge clk) first <= 1'b0;
  always @(*) if (first) assume (!rst_n);

  // The demodulator decides a bit only while tc_clk is low, a few clocks after the symbol boundary.
  always @(*) assume (!(out_en && bit_lock && soft_valid && !hold && tc_clk));

`ifndef RELEASE_MID_BIT
  // A release while a bit still finishes leaves that bit counted as clocked, also when out_en
  // then cuts it, so a bit decided before the next fall would finish at the next channel reset
  // instead of being dropped. tcd_out_release keeps that case and fails, so we leave it out here.
  logic unsettled;
  wire release_mid_bit = u_props.run_last && u_props.hold_last && !hold &&
                         u_props.stage_q != 2'd0 && u_props.finish_q;
  wire still_unsettled = (unsettled || release_mid_bit) && !u_props.fall_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) unsettled <= 1'b0;
    else unsettled <= still_unsettled && !hold;
  end

  always @(*) assume (!(still_unsettled && out_en && bit_lock && soft_valid && !hold));
`endif

  rbx_tcd_out #(
      .FIFO_DEPTH(4)
  ) u_out (
      .clk         (clk),
      .rst_n       (rst_n),
      .chan_rst_n  (chan_rst_n),
      .hold        (hold),
      .out_en      (out_en),
      .count_clear (count_clear),
      .bit_lock    (bit_lock),
      .soft_valid  (soft_valid),
      .soft_bit    (soft_bit),
      .sym_half    (sym_half),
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

  rbx_tcd_hold_props u_props (
      .clk       (clk),
      .rst_n     (rst_n),
      .hold      (hold),
      .out_en    (out_en),
      .bit_lock  (bit_lock),
      .soft_valid(soft_valid),
      .soft_sign (soft_bit[5]),
      .tc_tdata  (tc_tdata),
      .tc_tvalid (tc_tvalid),
      .tc_tready (tc_tready),
      .tc_bit    (tc_bit),
      .tc_clk    (tc_clk)
  );

endmodule
