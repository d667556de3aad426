// Telecommand outputs under a channel reset, and the floors of the serial phases
module rbx_tcd_hold_props #(
    parameter integer LEN_W = 24
) (
    input logic        clk,
    input logic        rst_n,
    input logic        hold,
    input logic        out_en,
    input logic        bit_lock,
    input logic        soft_valid,
    input logic        soft_sign,
    input logic        sym_half,
    input logic [39:0] sym_nominal,
    input logic [ 7:0] tc_tdata,
    input logic        tc_tvalid,
    input logic        tc_tready,
    input logic        tc_bit,
    input logic        tc_clk
);

  localparam logic [1:0] IDLE = 2'd0;
  localparam logic [1:0] WAIT = 2'd1;
  localparam logic [1:0] HIGH = 2'd2;
  localparam logic [1:0] TAIL = 2'd3;

  // floors as sums of the nominal word, 115/128 and 123/128 of 2^39
  localparam logic [40:0] RISE_FLOOR = 41'd115 << 32;
  localparam logic [40:0] FALL_FLOOR = 41'd123 << 32;

  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
    else reset_seen <= reset_seen;
  end

  function automatic logic [LEN_W-1:0] step(input logic [LEN_W-1:0] count);
    step = (&count) ? count : count + 1'b1;
  endfunction

  function automatic logic [40:0] add_word(input logic [40:0] count, input logic [39:0] word);
    logic [41:0] sum;
    sum = {1'b0, count} + {2'b00, word};
    add_word = sum[41] ? '1 : sum[40:0];
  endfunction

  // a finishing bit carried through a release, and the symbol boundary the stage waits for
  logic carry_q;
  logic ready_q;

  // the clock before
  logic       run_last;
  logic       hold_last;
  logic       en_last;
  logic       clk_last;
  logic       bit_last;
  logic       valid_last;
  logic       ready_last;
  logic [7:0] data_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_last   <= 1'b0;
      hold_last  <= 1'b0;
      en_last    <= 1'b0;
      clk_last   <= 1'b0;
      bit_last   <= 1'b0;
      valid_last <= 1'b0;
      ready_last <= 1'b0;
      data_last  <= 8'd0;
    end else begin
      run_last   <= 1'b1;
      hold_last  <= hold;
      en_last    <= out_en;
      clk_last   <= tc_clk;
      bit_last   <= tc_bit;
      valid_last <= tc_tvalid;
      ready_last <= tc_tready;
      data_last  <= tc_tdata;
    end
  end

  wire hold_start = hold & ~(run_last & hold_last);
  wire held = hold & ~hold_start;

  // The active settings read zero under a channel reset, so held and finishing phases count the
  // word of the last running clock.
  logic [39:0] nominal_q;
  wire [39:0] word = (hold | carry_q) ? nominal_q : sym_nominal;

  // Serial bit model. In normal running it predicts each edge of tc_clk from sym_half and the
  // floors, and measures each bit's low phase (symbol boundary to rise) and high phase. When the
  // channel is held it predicts tc_clk and tc_bit from those lengths and the floors.
  logic [ 1:0] stage_q;
  logic        bit_q;
  logic        finish_q;
  logic        clocked_q;
  logic        half_q;
  logic        mid_q;
  logic        closed_q;
  logic [40:0] floor_q;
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
  wire mid = running & out_en & ~half_q & sym_half;

  // A decision while tc_clk is high or before the last bit has risen is turned away.
  wire decide = out_en & bit_lock & soft_valid & ~hold & ready_q;
  wire take = decide & (stage == IDLE);

  // A rise waits for its floor and the first mid-symbol after the take, a fall for its floor and the
  // boundary that closes the bit's symbol, which is kept once passed.
  wire mid_due = mid | mid_q;
  wire sym_low = running & out_en & ~sym_half;
  wire rise_floor_met = floor_q >= RISE_FLOOR;
  wire fall_floor_met = floor_q >= FALL_FLOOR;
  wire rise_due = mid_due & rise_floor_met;
  wire fall_due = (sym_low | closed_q) & fall_floor_met;

  wire rise_run = run_last & ~hold_last & ~carry_q & tc_clk & ~clk_last;
  wire fall_run = run_last & ~hold_last & ~carry_q & en_last & clk_last & ~tc_clk & (stage_q == HIGH);
  wire fall_seen = run_last & clk_last & ~tc_clk & (hold_last | en_last);
  wire clocked = clocked_q | (fall_seen & ~carry_q);
  // the low phase of a bit that rose on the edge just before, and the high phase a hold repeats
  wire [LEN_W-1:0] low_now = rise_run ? gap_last : low_len;
  wire [LEN_W-1:0] high_repeat = finish_q ? high_len : low_now;

  logic [1:0] stage_next;

  always @(*) begin
    if (!hold && !carry_q) begin
      stage_next = take ? WAIT : !out_en ? IDLE : stage;
    end else if (stage != HIGH && (!finish_q || !hold)) begin
      stage_next = IDLE;
    end else begin
      case (stage)
        WAIT: stage_next = (gap_q >= low_len && rise_floor_met) ? HIGH : WAIT;
        HIGH: stage_next = (high_age >= high_repeat && fall_floor_met) ? TAIL : HIGH;
        default: stage_next = IDLE;
      endcase
    end
  end

  wire rise_now = (stage == WAIT) & (running ? out_en & rise_due : stage_next == HIGH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q    <= IDLE;
      carry_q    <= 1'b0;
      ready_q    <= 1'b0;
      half_q     <= 1'b0;
      mid_q      <= 1'b0;
      closed_q   <= 1'b0;
      nominal_q  <= '0;
      floor_q    <= '0;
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
      mid_q      <= running & out_en & (stage == WAIT) & mid_due & ~rise_floor_met;
      closed_q   <= running & out_en & (boundary | closed_q & ~(mid & (stage == WAIT)));
      nominal_q  <= word;
      floor_q    <= (take | rise_now) ? {1'b0, word} : add_word(floor_q, word);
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
  // running. Until a floor holds an edge, every rise of tc_clk and every fall in a hold or after a
  // release is checked against it. Every phase is checked against its floor, counted with the word
  // of each clock since the last edge of tc_clk.
  logic [LEN_W-1:0] clk_run_q;
  logic [LEN_W-1:0] half_min;
  logic [40:0] run_floor_q;
  logic floor_held_q;
  logic cut_last;
  logic pred_last;
  wire [LEN_W-1:0] run_now = (run_last && tc_clk != clk_last) ? {{(LEN_W - 1) {1'b0}}, 1'b1} : step(clk_run_q);
  wire [LEN_W-1:0] low_seen = mid ? gap_q : '1;
  wire [LEN_W-1:0] high_seen = fall_run ? high_run_q : '1;
  wire [LEN_W-1:0] half_seen = (low_seen < high_seen) ? low_seen : high_seen;
  wire clk_rise = run_last & tc_clk & ~clk_last;
  wire clk_fall = run_last & ~tc_clk & clk_last;
  wire floor_holds = running ? out_en & (stage == WAIT ? mid_due & ~rise_floor_met :
                                         stage == HIGH & (sym_low | closed_q) & ~fall_floor_met) :
      stage == WAIT ? stage_next == WAIT && gap_q >= low_len :
      stage == HIGH & stage_next == HIGH && high_age >= high_repeat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clk_run_q    <= '0;
      half_min     <= '1;
      run_floor_q  <= '0;
      floor_held_q <= 1'b0;
      cut_last     <= 1'b0;
      pred_last    <= 1'b0;
    end else begin
      clk_run_q    <= run_now;
      run_floor_q  <= (run_last && tc_clk != clk_last) ? {1'b0, word} : add_word(run_floor_q, word);
      floor_held_q <= floor_held_q | floor_holds;
      cut_last     <= running & ~out_en;
      pred_last    <= predict;
      if (half_seen < half_min) half_min <= half_seen;
    end
  end

  // In normal running each edge comes in the clock after the one that made it due, and a cut
  // pulls tc_clk low.
  logic wait_last;
  logic high_last;
  logic idle_last;
  logic rise_due_last;
  logic fall_due_last;
  logic take_last;
  logic sign_last;
  logic running_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_last     <= 1'b0;
      high_last     <= 1'b0;
      idle_last     <= 1'b0;
      rise_due_last <= 1'b0;
      fall_due_last <= 1'b0;
      take_last     <= 1'b0;
      sign_last     <= 1'b0;
      running_last  <= 1'b0;
    end else begin
      wait_last     <= running & (stage == WAIT);
      high_last     <= running & (stage == HIGH);
      idle_last     <= running & (stage == IDLE);
      rise_due_last <= out_en & rise_due;
      fall_due_last <= ~out_en | fall_due;
      take_last     <= take;
      sign_last     <= soft_sign;
      running_last  <= running;
    end
  end

  logic pulse_ok;
  logic floor_ok;
  logic follow_ok;
  assign pulse_ok = !(clk_rise || (clk_fall && pred_last)) || (clk_run_q >= half_min) || floor_held_q;
  assign floor_ok = !(clk_rise || (clk_fall && !cut_last)) ||
      (run_floor_q >= (clk_rise ? RISE_FLOOR : FALL_FLOOR));
  assign follow_ok = !run_last || (!wait_last || tc_clk == rise_due_last) &&
      (!high_last || tc_clk == !fall_due_last) && (!idle_last || !tc_clk);

  logic decide_ok;
  logic offer_ok;
  logic quiet_ok;
  logic rise_ok;
  logic start_ok;
  logic clk_ok;
  logic bit_ok;

  // in running tc_bit changes only on a taken decision or a cut
  assign decide_ok = !(run_last && running_last) || (tc_bit == (take_last ? !sign_last : en_last && bit_last));
  assign offer_ok  = !(run_last && valid_last && !ready_last) || (tc_tvalid && tc_tdata == data_last);
  assign quiet_ok  = !(run_last && held) || !tc_tvalid || (valid_last && !ready_last);
  assign rise_ok   = !(run_last && tc_clk && !clk_last) || hold_last || carry_q || (stage_q == WAIT);
  assign start_ok  = !(hold_start && finish_q && stage != IDLE) || (tc_bit == bit_q);
  assign clk_ok    = !(predict || pred_last) || (tc_clk == (stage_q == HIGH));
  assign bit_ok    = !(predict || pred_last) || (tc_bit == (stage_q != IDLE && bit_q));

`ifdef FORMAL
  always @(*) begin
    if (rst_n && reset_seen) begin
      assert (decide_ok);
      assert (offer_ok);
      assert (quiet_ok);
      assert (rise_ok);
      assert (pulse_ok);
      assert (floor_ok);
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
  a_floor :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) floor_ok);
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
