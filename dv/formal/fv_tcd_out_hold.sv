// Proof harness of the telecommand output stage under a free channel reset, wired as in rbx_rx
module fv_tcd_out_hold (
    input logic        clk,
    input logic        rst_n,
    input logic        hold,
    input logic        out_en,
    input logic        count_clear,
    input logic        bit_lock,
    input logic        soft_valid,
    input logic [ 5:0] soft_bit,
    input logic        sym_half,
    input logic [39:0] nominal,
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

  // channel reset flop, as in rbx_rx
  wire chan_rst_n;
  wire held;
  wire chan_reload;

  rbx_chan_rst u_chan_rst (
      .clk        (clk),
      .rst_n      (rst_n),
      .hold       (hold),
      .chan_rst_n (chan_rst_n),
      .chan_held  (held),
      .chan_reload(chan_reload)
  );

  rbx_chan_rst_props u_rst_props (
      .clk        (clk),
      .rst_n      (rst_n),
      .hold       (hold),
      .chan_rst_n (chan_rst_n),
      .chan_held  (held),
      .chan_reload(chan_reload)
  );

  logic first = 1'b1;
  always @(posedge clk) first <= 1'b0;
  always @(*) if (first) assume (!rst_n);

  // A nominal half symbol of one clock meets both phase floors in the first clock, so the stage
  // follows sym_half. With FREE_NOMINAL the word is any constant from 2^36 to 2^37, a half symbol
  // of 4 to 8 clocks, so that the floors hold edges and turn decisions away.
  localparam logic [39:0] NOMINAL = 40'h80_0000_0000;
  logic [39:0] nominal_q;
  always @(posedge clk) nominal_q <= nominal;
`ifdef FREE_NOMINAL
  always @(*) assume (nominal >= 40'h10_0000_0000 && nominal <= 40'h20_0000_0000);
  always @(*) if (!first) assume (nominal == nominal_q);
`else
  always @(*) assume (nominal == NOMINAL);
`endif

  // The active settings read zero while the channel is held and in its reload clock.
  wire [39:0] sym_nominal = (held || chan_reload) ? 40'd0 : nominal;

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

  rbx_tcd_hold_props u_props (
      .clk        (clk),
      .rst_n      (rst_n),
      .hold       (held),
      .out_en     (out_en),
      .bit_lock   (bit_lock),
      .soft_valid (soft_valid),
      .soft_sign  (soft_bit[5]),
      .sym_half   (sym_half),
      .sym_nominal(sym_nominal),
      .tc_tdata   (tc_tdata),
      .tc_tvalid  (tc_tvalid),
      .tc_tready  (tc_tready),
      .tc_bit     (tc_bit),
      .tc_clk     (tc_clk)
  );

  // induction invariants: the checker's bit model against the serial stage
  wire armed = u_out.out_armed_q;
  wire high = u_out.out_clk_q;
  wire tail = u_out.out_tail_q;
  wire timed = u_out.out_timed_q;
  wire fell = u_out.out_fell_q;
  wire [23:0] phase = u_out.out_phase_q;
  wire [1:0] stage_q = u_props.stage_q;
  wire just_rose = u_props.rise_run;

  always @(*) begin
    if (rst_n && !first && u_props.reset_seen) begin
      assert (!(armed && high));
      assert (!(armed || high || tail) || u_out.out_nominal_q == nominal);
`ifndef FREE_NOMINAL
      assert (!(armed || high) || u_out.out_span_q[40:32] >= 9'd123);
      assert (!u_props.mid_q);
`endif
      assert (u_out.out_cross_q == u_props.mid_q);
      assert (u_out.out_closed_q == u_props.closed_q);
      assert (u_out.out_gap_q == u_props.gap_q);
      assert (u_props.floor_q < u_props.FALL_FLOOR ? u_out.out_span_q == u_props.floor_q :
              u_out.out_span_q >= u_props.FALL_FLOOR && u_out.out_span_q <= u_props.floor_q);
      assert (u_out.out_nominal_q == u_props.nominal_q);
      assert (u_props.nominal_q == 40'd0 || u_props.nominal_q == nominal);
      // the run of tc_clk against the floor count of the stage
      assert (!(armed && !high) || u_props.run_floor_q >= u_props.floor_q);
      assert (!high || just_rose || {1'b0, u_props.run_floor_q} + {2'b00, nominal} >= {1'b0, u_props.floor_q});
      assert (u_out.out_half_q == u_props.half_q);
      assert (u_out.out_ready_q == u_props.ready_q);
      assert (u_out.out_carry_q == u_props.carry_q);
      assert (!high || phase == u_props.high_age);
      assert (!just_rose || u_out.out_low_q == u_props.gap_last);
      assert (!(timed || fell || high) || just_rose || u_out.out_low_q == u_props.low_len);
      assert (!fell || u_out.out_high_q == u_props.high_run_q);
      assert (!(timed && !fell) || u_out.out_high_q == u_props.high_len);
      assert (!(armed || high || tail) || (u_props.finish_q == timed && u_props.bit_q == u_out.out_bit_q));
      assert (!u_props.hold_last || !u_props.clocked_q);
      assert (!u_props.carry_q || !u_props.clocked_q);
      assert (!u_props.carry_q || !u_out.out_ready_q);
      if (!u_props.run_last) begin
        assert (!armed && !high && !tail && !timed && !fell && stage_q == 2'd0);
      end else if (u_props.hold_last || u_props.carry_q) begin
        assert ((stage_q == 2'd1) == (armed && !high));
        assert ((stage_q == 2'd2) == high);
        assert ((stage_q == 2'd3) == tail);
        assert (!fell);
        assert (!armed || timed);
      end else begin
        assert (!tail);
        assert (stage_q != 2'd3);
        assert (stage_q != 2'd1 || (armed && !high) || (high && phase == 24'd1 && just_rose));
        assert (stage_q != 2'd2 || high || (fell && !armed));
        assert (stage_q != 2'd0 || (!armed && !high));
        assert (u_props.clk_last == high || fell || just_rose || !u_props.en_last);
      end
      // pulse widths, until a floor holds an edge
`ifndef FREE_NOMINAL
      assert (!u_props.floor_held_q);
`endif
      if (!u_props.floor_held_q) begin
        assert (!(u_out.out_closed_q && high));
        assert (!(timed || fell || high || tail) || just_rose || u_props.low_len >= u_props.half_min);
        assert (!just_rose || u_props.gap_last >= u_props.half_min);
        assert (!(timed && !fell) || u_props.high_len >= u_props.half_min);
        assert (!((stage_q == 2'd1 || u_props.ready_q) && !high) || u_props.run_now >= u_props.gap_q);
      end
      assert (!high || u_props.run_now == u_props.high_age);
      if (u_props.run_last && !held && !u_props.carry_q) begin
        assert (u_props.clocked == (timed || fell));
      end
    end
  end

endmodule
