// Telecommand outputs under a channel reset: the offered beat, then the serial bit in progress
//
// The checker measures each bit's low phase (symbol boundary to rise) and high phase in normal
// running. When the channel is held, it predicts tc_clk and tc_bit clock by clock: a risen bit and a
// bit loaded after a bit was clocked finish on the last measured lengths, any other bit goes low.
// A risen bit goes on to its fall through a release and does not count as clocked, a bit that has
// not risen by the release goes low. No phase of tc_clk is shorter than the shortest half of the
// symbol clock that the stage followed, except a high phase cut by out_en.
module rbx_tcd_hold_props #(
    parameter integer LEN_W = 24
) (
    input logic       clk,
    input logic       rst_n,
    input logic       hold,
    input logic       out_en,
    input logic       bit_lock,
    input logic       soft_valid,
    input logic       soft_sign,
    input logic       sym_half,
    input logic [7:0] tc_tdata,
    input logic       tc_tvalid,
    input logic       tc_tready,
    input logic       tc_bit,
    input logic       tc_clk
);

  localparam logic [1:0] IDLE = 2'd0;
  localparam logic [1:0] WAIT = 2'd1;
  localparam logic [1:0] HIGH = 2'd2;
  localparam logic [1:0] TAIL = 2'd3;

  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
    else reset_seen <= reset_seen;
  end

  function automatic logic [LEN_W-1:0] step(input logic [LEN_W-1:0] count);
    step = (&count) ? count : count + 1'b1;
  endfunction

  // a finishing bit carried through a release, and the symbol boundary the stage waits for
  logic carry_q;
  logic ready_q;
  wire take = out_en & bit_lock & soft_valid & ~hold & ready_q;

  // the clock before
  logic       run_last;
  logic       hold_last;
  logic       en_last;
  logic       clk_last;
  logic       valid_last;
  logic       ready_last;
  logic [7:0] data_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_last   <= 1'b0;
      hold_last  <= 1'b0;
      en_last    <= 1'b0;
      clk_last   <= 1'b0;
      valid_last <= 1'b0;
      ready_last <= 1'b0;
      data_last  <= 8'd0;
    end else begin
      run_last   <= 1'b1;
      hold_last  <= hold;
      en_last    <= out_en;
      clk_last   <= tc_clk;
      valid_last <= tc_tvalid;
      ready_last <= tc_tready;
      data_last  <= tc_tdata;
    end
  end

  wire hold_start = hold & ~(run_last & hold_last);
  wire held = hold & ~hold_start;

  // serial bit model
  logic [1:0] stage_q;
  logic       bit_q;
  logic       finish_q;
  logic       clocked_q;
  logic       half_q;
  logic [LEN_W-1:0] gap_q;
  logic [LEN_W-1:0] gap_last;
  logic [LEN_W-1:0] high_run_q;
  logic [LEN_W-1:0] low_len;
  logic [LEN_W-1:0] high_len;

  // In running clocks and the first held one the stage is read from tc_clk, later it is predicted.
  wire [1:0] seen_stage = tc_clk ? HIGH : (stage_q == WAIT) ? WAIT : IDLE;
  wire predict = held | carry_q;
  wire [1:0] stage = predict ? stage_q : seen_stage;
  wire [LEN_W-1:0] high_age = step(high_run_q);
  wire running = ~hold & ~carry_q;
  wire boundary = running & out_en & half_q & ~sym_half;

  wire rise_run = run_last & ~hold_last & ~carry_q & tc_clk & ~clk_last;
  wire fall_run = run_last & ~hold_last & ~carry_q & en_last & clk_last & ~tc_clk & (stage_q == HIGH);
  wire fall_seen = run_last & clk_last & ~tc_clk & (hold_last | en_last);
  wire clocked = clocked_q | (fall_seen & ~carry_q);
  // the low phase of a bit that rose on the edge just before
  wire [LEN_W-1:0] low_now = rise_run ? gap_last : low_len;

  logic [1:0] stage_next;

  always @(*) begin
    if (!hold && !carry_q) begin
      stage_next = take ? WAIT : !out_en ? IDLE : stage;
    end else if (stage != HIGH && (!finish_q || !hold)) begin
      stage_next = IDLE;
    end else begin
      case (stage)
        WAIT: stage_next = (gap_q >= low_len) ? HIGH : WAIT;
        HIGH: stage_next = (high_age >= (finish_q ? high_len : low_now)) ? TAIL : HIGH;
        default: stage_next = IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q    <= IDLE;
      carry_q    <= 1'b0;
      ready_q    <= 1'b0;
      half_q     <= 1'b0;
      bit_q      <= 1'b0;
      finish_q   <= 1'b0;
      clocked_q  <= 1'b0;
      gap_q      <= '0;
      gap_last   <= '0;
      high_run_q <= '0;
      low_len    <= '0;
      high_len   <= '0;
    end else begin
      stage_q    <= stage_next;
      carry_q    <= (hold | carry_q) & (stage_next != IDLE);
      ready_q    <= running & (boundary | ready_q & (out_en | ~tc_clk));
      half_q     <= running & out_en & sym_half;
      clocked_q  <= clocked & ~hold;
      gap_q      <= boundary ? {{(LEN_W - 1) {1'b0}}, 1'b1} : step(gap_q);
      gap_last   <= gap_q;
      high_run_q <= (stage == HIGH) ? high_age : '0;
      if (take) begin
        bit_q    <= ~soft_sign;
        finish_q <= clocked;
      end
      if (rise_run) low_len <= gap_last;
      if (fall_run) high_len <= high_run_q;
    end
  end

  // Pulse widths. half_min is the shortest half of the symbol clock that the stage has followed: the
  // time from the boundary it saw to a rise of sym_half, and the high phase of a bit in normal
  // running. Every rise of tc_clk and every fall in a hold or after a release is checked against it.
  logic [LEN_W-1:0] clk_run_q;
  logic [LEN_W-1:0] half_min;
  logic sym_last;
  logic sym_last2;
  logic cut_last;
  logic pred_last;
  wire [LEN_W-1:0] run_now = (run_last && tc_clk != clk_last) ? {{(LEN_W - 1) {1'b0}}, 1'b1} : step(clk_run_q);
  wire sym_rise_seen = running & out_en & ~half_q & sym_half;
  wire [LEN_W-1:0] low_seen = sym_rise_seen ? gap_q : '1;
  wire [LEN_W-1:0] high_seen = fall_run ? high_run_q : '1;
  wire [LEN_W-1:0] half_seen = (low_seen < high_seen) ? low_seen : high_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clk_run_q <= '0;
      half_min  <= '1;
      sym_last  <= 1'b0;
      sym_last2 <= 1'b0;
      cut_last  <= 1'b0;
      pred_last <= 1'b0;
    end else begin
      clk_run_q <= run_now;
      sym_last  <= sym_half;
      sym_last2 <= sym_last;
      cut_last  <= running & ~out_en;
      pred_last <= predict;
      if (half_seen < half_min) half_min <= half_seen;
    end
  end

  logic pulse_ok;
  logic follow_ok;
  wire clk_rise = run_last & tc_clk & ~clk_last;
  wire clk_fall = run_last & ~tc_clk & clk_last;
  // a rise, or a fall that the stage timed itself, ends a phase no shorter than half_min
  assign pulse_ok = !(clk_rise || (clk_fall && pred_last)) || (clk_run_q >= half_min);
  // in normal running tc_clk rises and falls on the clock after sym_half does
  assign follow_ok = !((clk_rise || (clk_fall && !cut_last)) && !pred_last && !hold_last) ||
      (sym_last == tc_clk && sym_last2 != tc_clk);

  logic decide_ok;
  logic offer_ok;
  logic quiet_ok;
  logic rise_ok;
  logic start_ok;
  logic clk_ok;
  logic bit_ok;

  assign decide_ok = !(take && tc_clk);
  assign offer_ok  = !(run_last && valid_last && !ready_last) || (tc_tvalid && tc_tdata == data_last);
  assign quiet_ok  = !(run_last && held) || !tc_tvalid || (valid_last && !ready_last);
  assign rise_ok   = !(run_last && tc_clk && !clk_last) || hold_last || carry_q || (stage_q == WAIT);
  assign start_ok  = !(hold_start && finish_q && stage != IDLE) || (tc_bit == bit_q);
  assign clk_ok    = !predict || (tc_clk == (stage_q == HIGH));
  assign bit_ok    = !predict || (tc_bit == (stage_q != IDLE && bit_q));

`ifdef FORMAL
  always @(*) begin
    if (rst_n && reset_seen) begin
      assert (decide_ok);
      assert (offer_ok);
      assert (quiet_ok);
      assert (rise_ok);
      assert (pulse_ok);
      assert (follow_ok);
      assert (start_ok);
      assert (clk_ok);
      assert (bit_ok);
    end
  end
`else
  a_decide :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) decide_ok);
  a_offer :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) offer_ok);
  a_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) quiet_ok);
  a_rise :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rise_ok);
  a_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pulse_ok);
  a_follow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) follow_ok);
  a_start :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) start_ok);
  a_clk :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) clk_ok);
  a_bit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) bit_ok);
`endif

endmodule
