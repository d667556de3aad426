// Proof harness of the serial floors, with a short nominal half symbol and a steered sym_half
//
// With FLOOR_HOLD the stage sits behind the channel reset flop as in rbx_rx, with a free channel
// reset bit and EN set, and only the floors and the bit rule are checked.
module fv_tcd_out_floor #(
    parameter integer MAX_HALF = 16
) (
    input logic        clk,
    input logic        rst_n,
    input logic        hold,
    input logic        out_en,
    input logic        count_clear,
    input logic        bit_lock,
    input logic        soft_valid,
    input logic [ 5:0] soft_bit,
    input logic        sym_half,
    input logic [39:0] sym_nominal,
    input logic        tc_tready
);

  // H from 6 to 12 clocks
  localparam logic [39:0] NOMINAL_MIN = 40'd45812984491;
  localparam logic [39:0] NOMINAL_MAX = 40'd91625968981;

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

  always @(*) assume (!(out_en && count_clear));

  // nominal word
  logic [39:0] nominal_last;
  logic        en_last;
  always @(posedge clk) begin
    nominal_last <= sym_nominal;
    en_last      <= out_en;
  end

  always @(*) begin
    assume (sym_nominal >= NOMINAL_MIN && sym_nominal <= NOMINAL_MAX);
    if (!first) assume (sym_nominal == nominal_last || (!out_en && !en_last));
  end

  // channel reset
  wire chan_rst_n;
  wire held;
  wire chan_reload;

`ifdef FLOOR_HOLD
  rbx_chan_rst u_chan_rst (
      .clk        (clk),
      .rst_n      (rst_n),
      .hold       (hold),
      .chan_rst_n (chan_rst_n),
      .chan_held  (held),
      .chan_reload(chan_reload)
  );

  always @(*) if (!first) assume (out_en);

  // Induction invariant, as in fv_tcd_out_hold: while a bit is in flight the stage's copy of the
  // nominal word, which times a bit finishing under a hold, equals the constant word of the harness.
  wire in_flight = u_out.out_armed_q || u_out.out_clk_q || u_out.out_tail_q;
  always @(*) if (rst_n && !first && in_flight) assert (u_out.out_nominal_q == sym_nominal);

  // a finishing bit's rise and fall on their floors, from the second held clock
  logic held_last;
  always @(posedge clk) held_last <= held;
  always @(*) begin
    if (rst_n && !first) begin
      cover (held && held_last && u_props.low_exact);
      cover (held && held_last && u_props.high_exact);
    end
  end
`else
  assign chan_rst_n  = rst_n;
  assign held        = 1'b0;
  assign chan_reload = 1'b0;

  always @(*) assume (!hold);

  // The symbol NCO never stops while enabled, so each half of sym_half is bounded here. Without a
  // bound a bit could wait unseen for its rise longer than any induction depth.
  logic [7:0] half_run;
  logic       sym_last;
  always @(posedge clk) begin
    sym_last <= sym_half;
    half_run <= (first || sym_half != sym_last) ? 8'd1 : (half_run == 8'hff) ? half_run : half_run + 8'd1;
  end
  always @(*) if (!first && out_en) assume (half_run < 8'(MAX_HALF) || sym_half != sym_last);
`endif

  rbx_tcd_out #(
      .FIFO_DEPTH(4)
  ) u_out (
      .clk         (clk),
      .rst_n       (rst_n),
      .chan_rst_n  (chan_rst_n),
      .hold        (held),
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

  // Each phase waits at most two halves for its edge of sym_half past its floor (12 clocks at most).
  // Behind the channel reset a bit may be dropped, or finish on stored lengths with tc_bit falling
  // after it, and neither shows at the pins in time, so rises are not matched to bits there and
  // tc_bit may fall in any low clock.
  rbx_tcd_out_floor_props #(
`ifdef FLOOR_HOLD
      .ONE_RISE(1'b0)
`else
      .RISE_MAX(2 * MAX_HALF + 16),
      .FALL_MAX(2 * MAX_HALF + 16)
`endif
  ) u_props (
      .clk        (clk),
      .rst_n      (rst_n),
      .out_en     (out_en),
      .count_clear(count_clear),
      .count_reset(!chan_rst_n),
`ifdef FLOOR_HOLD
      .finishing  (1'b1),
`else
      .finishing  (1'b0),
`endif
      .drop       (!out_en),
      .sym_half   (sym_half),
      .sym_nominal(sym_nominal),
      .bit_count  (bit_count),
      .tc_bit     (tc_bit),
      .tc_clk     (tc_clk)
  );

endmodule
