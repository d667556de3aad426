// AGC loop: total gain integrator, analog word, delayed compensation and digital gain
//
// Each detector result moves the total gain G (log2 of amplitude) by the power error over two, shifted
// right by the loop shift, or down by the attack step when the window saw too many full-scale clocks.
// The analog word follows G one step per clock with half a step of hysteresis. A new word is sent at
// once, and the matching analog part is taken out of the digital gain DELAY clocks later, so the
// digital gain G - analog is an antilog of the remainder.
module rbx_agc_loop (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               run,
    input  wire               load,
    input  wire               freeze,
    input  wire        [ 3:0] shift,
    input  wire        [15:0] setpoint,
    input  wire        [12:0] step_db,
    input  wire        [ 7:0] init_word,
    input  wire        [11:0] delay,
    input  wire        [15:0] fs_threshold,
    input  wire        [15:0] attack_db,
    input  wire               log_valid,
    input  wire signed [17:0] log_power,
    input  wire        [15:0] fs_count,
    output wire        [ 7:0] gain_word,
    output wire signed [17:0] gain_mant,
    output wire signed [ 2:0] gain_exp,
    output wire               evt_sat,
    output wire signed [23:0] total_gain,
    output wire signed [10:0] digital_gain,
    output wire               running,
    output wire               fast,
    output wire               pending,
    output wire               gain_limit,
    output wire               digital_limit,
    output wire               word_limit
);

  localparam integer GAIN_W = 24;
  localparam integer GAIN_FRAC = 16;
  localparam integer MUL_W = 20;
  localparam integer PROD_W = 2 * MUL_W;
  localparam integer DIG_W = 11;
  localparam integer DIG_DROP = 8;
  localparam integer ERR_W = 19;
  localparam integer DELTA_W = ERR_W + 5;
  localparam integer WIDE_W = GAIN_W + 2;
  localparam integer MARGIN_W = GAIN_W + 3;
  localparam integer SETTLE = 16;
  // clocks from the analog part to the gain at the multiplier
  localparam [11:0] GAIN_PIPE = 12'd3;
  localparam [7:0] WORD_MAX = 8'd255;
  // log2 units per dB, 1/(20 log10 2), with 19 fraction bits
  localparam signed [MUL_W-1:0] LOG2_PER_DB = 20'sd87082;
  // digital gain range, -4 to +4 in log2 (-24 dB to +24 dB)
  localparam signed [WIDE_W-1:0] DIG_MIN = -(26'sd4 <<< GAIN_FRAC);
  localparam signed [WIDE_W-1:0] DIG_MAX = 26'sd4 <<< GAIN_FRAC;
  localparam signed [WIDE_W-1:0] GAIN_MAX = (26'sd1 <<< (GAIN_W - 1)) - 26'sd1;
  localparam integer ROUND_W = GAIN_W - DIG_DROP + 2;
  localparam signed [ROUND_W-1:0] DIG_TOP = (1 <<< (DIG_W - 1)) - 1;
  localparam signed [ROUND_W-1:0] DIG_BOTTOM = -(1 <<< (DIG_W - 1));

  // conversions on the loop multiplier, four slots in turn
  reg [1:0] loop_slot_q;
  reg [1:0] loop_tag_q[0:2];
  reg signed [MUL_W-1:0] loop_a;
  reg signed [MUL_W-1:0] loop_b;
  wire loop_prod_valid;
  // verilator lint_off UNUSEDSIGNAL
  // every operand pair is non-negative and small, so the top product bit stays clear
  wire signed [PROD_W-1:0] loop_prod;
  // verilator lint_on UNUSEDSIGNAL
  reg [GAIN_W-1:0] loop_step_q;
  reg [GAIN_W-1:0] loop_attack_q;
  reg signed [GAIN_W-1:0] loop_word_analog_q;
  reg signed [GAIN_W-1:0] loop_analog_max_q;
  reg [7:0] loop_word_q;

  always @(*) begin
    case (loop_slot_q)
      2'd0: begin
        loop_a = {{(MUL_W - 13) {1'b0}}, step_db};
        loop_b = LOG2_PER_DB;
      end
      2'd1: begin
        loop_a = {{(MUL_W - 16) {1'b0}}, attack_db};
        loop_b = LOG2_PER_DB;
      end
      2'd2: begin
        loop_a = {{(MUL_W - 8) {1'b0}}, loop_word_q};
        loop_b = loop_step_q[MUL_W-1:0];
      end
      default: begin
        loop_a = {{(MUL_W - 8) {1'b0}}, WORD_MAX};
        loop_b = loop_step_q[MUL_W-1:0];
      end
    endcase
  end

  rbx_mul #(
      .A_W   (MUL_W),
      .B_W   (MUL_W),
      .STAGES(3)
  ) u_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .a        (loop_a),
      .b        (loop_b),
      .out_valid(loop_prod_valid),
      .p        (loop_prod)
  );

  // convergent rounding of the dB conversions
  wire loop_step_up = loop_prod[14] && ((|loop_prod[13:0]) || loop_prod[15]);
  wire loop_attack_up = loop_prod[12] && ((|loop_prod[11:0]) || loop_prod[13]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_slot_q        <= 2'd0;
      loop_tag_q[0]      <= 2'd0;
      loop_tag_q[1]      <= 2'd0;
      loop_tag_q[2]      <= 2'd0;
      loop_step_q        <= {GAIN_W{1'b0}};
      loop_attack_q      <= {GAIN_W{1'b0}};
      loop_word_analog_q <= {GAIN_W{1'b0}};
      loop_analog_max_q  <= {GAIN_W{1'b0}};
    end else begin
      loop_slot_q   <= loop_slot_q + 2'd1;
      loop_tag_q[0] <= loop_slot_q;
      loop_tag_q[1] <= loop_tag_q[0];
      loop_tag_q[2] <= loop_tag_q[1];
      if (loop_prod_valid) begin
        case (loop_tag_q[2])
          2'd0: loop_step_q <= loop_prod[GAIN_W+14:15] + {{(GAIN_W - 1) {1'b0}}, loop_step_up};
          2'd1: loop_attack_q <= loop_prod[GAIN_W+12:13] + {{(GAIN_W - 1) {1'b0}}, loop_attack_up};
          2'd2: loop_word_analog_q <= loop_prod[GAIN_W-1:0];
          default: loop_analog_max_q <= loop_prod[GAIN_W-1:0];
        endcase
      end
    end
  end

  // wait for the conversions after every configuration load
  reg [4:0] loop_settle_q;
  reg loop_fresh_q;
  reg loop_running_q;
  reg loop_pending_q;
  reg signed [GAIN_W-1:0] loop_gain_q;
  reg signed [GAIN_W-1:0] loop_applied_q;
  reg signed [GAIN_W-1:0] loop_iter_analog_q;
  reg [7:0] loop_iter_word_q;
  reg signed [GAIN_W-1:0] loop_pending_analog_q;
  reg [11:0] loop_countdown_q;
  wire loop_init = run && !load && !loop_running_q && (loop_settle_q == 5'd0) && !loop_pending_q;

  // loop update, error and step
  wire signed [ERR_W-1:0] loop_error = $signed(
      {3'b000, setpoint}
  ) - $signed(
      {log_power[17], log_power}
  );
  wire signed [DELTA_W-1:0] loop_scaled = {loop_error, 5'b00000};
  wire signed [DELTA_W-1:0] loop_floor = loop_scaled >>> shift;
  wire [DELTA_W-1:0] loop_mask = ({{(DELTA_W - 1) {1'b0}}, 1'b1} << shift) - 1'b1;
  wire [DELTA_W-1:0] loop_rest = loop_scaled & loop_mask;
  wire [DELTA_W-1:0] loop_half = {1'b0, loop_mask[DELTA_W-1:1]} + 1'b1;
  wire loop_delta_up = (shift != 4'd0) &&
      ((loop_rest > loop_half) || ((loop_rest == loop_half) && loop_floor[0]));
  wire loop_fast_now = (fs_threshold != 16'd0) && (fs_count >= fs_threshold);

  reg signed [DELTA_W-1:0] loop_delta_q;
  reg loop_fast_q;
  reg loop_update_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_delta_q  <= {DELTA_W{1'b0}};
      loop_fast_q   <= 1'b0;
      loop_update_q <= 1'b0;
    end else begin
      loop_update_q <= log_valid && loop_running_q && !freeze && !load;
      if (log_valid) begin
        loop_delta_q <= loop_floor + {{(DELTA_W - 1) {1'b0}}, loop_delta_up};
        loop_fast_q  <= loop_fast_now;
      end
    end
  end

  // integrate and clamp
  wire signed [WIDE_W-1:0] loop_gain_wide = {
    {(WIDE_W - GAIN_W) {loop_gain_q[GAIN_W-1]}}, loop_gain_q
  };
  wire signed [WIDE_W-1:0] loop_attack_wide = {{(WIDE_W - GAIN_W) {1'b0}}, loop_attack_q};
  wire signed [WIDE_W-1:0] loop_delta_wide = {
    {(WIDE_W - DELTA_W) {loop_delta_q[DELTA_W-1]}}, loop_delta_q
  };
  wire signed [WIDE_W-1:0] loop_gain_next = loop_fast_q ? loop_gain_wide - loop_attack_wide :
      loop_gain_wide + loop_delta_wide;
  wire signed [WIDE_W-1:0] loop_max_wide = {
    {(WIDE_W - GAIN_W) {loop_analog_max_q[GAIN_W-1]}}, loop_analog_max_q
  };
  wire signed [WIDE_W-1:0] loop_top_raw = loop_max_wide + DIG_MAX - 26'sd1;

  // The limits and thresholds follow the conversions one clock late, well inside the settling
  // time after a load, so that no carry chain of theirs lies in the loop updates.
  reg signed [WIDE_W-1:0] loop_top_q;
  reg signed [MARGIN_W-1:0] loop_up_at_q;
  reg signed [MARGIN_W-1:0] loop_down_at_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_top_q     <= {WIDE_W{1'b0}};
      loop_up_at_q   <= {MARGIN_W{1'b0}};
      loop_down_at_q <= {MARGIN_W{1'b0}};
    end else begin
      loop_top_q     <= (loop_top_raw > GAIN_MAX) ? GAIN_MAX : loop_top_raw;
      loop_up_at_q   <= {3'b000, loop_step_q} + {4'b0000, loop_step_q[GAIN_W-1:1]};
      loop_down_at_q <= -{4'b0000, loop_step_q[GAIN_W-1:1]};
    end
  end

  reg loop_gain_limit_q;
  reg loop_evt_sat_q;
  reg loop_fast_state_q;

  // Analog word iteration, up while G - analog >= 1.5 steps and down while G - analog < -0.5
  // steps. Each test is the sign of G - analog - threshold. Its three terms are reduced to two by a
  // carry-save stage, and the sign comes from a carry select over the upper half, so no full carry
  // chain lies before the word step.
  wire [MARGIN_W-1:0] loop_gain_ext = {{3{loop_gain_q[GAIN_W-1]}}, loop_gain_q};
  wire [MARGIN_W-1:0] loop_iter_not = ~{{3{loop_iter_analog_q[GAIN_W-1]}}, loop_iter_analog_q};
  wire loop_up_negative;
  wire loop_down_negative;

  rbx_agc_sign #(
      .W(MARGIN_W)
  ) u_up_sign (
      .a       (loop_gain_ext),
      .b       (loop_iter_not),
      .c       (~loop_up_at_q),
      .negative(loop_up_negative)
  );

  rbx_agc_sign #(
      .W(MARGIN_W)
  ) u_down_sign (
      .a       (loop_gain_ext),
      .b       (loop_iter_not),
      .c       (~loop_down_at_q),
      .negative(loop_down_negative)
  );

  wire loop_step_zero = (loop_step_q == {GAIN_W{1'b0}});
  wire loop_go_up = !loop_step_zero && (loop_iter_word_q != WORD_MAX) && !loop_up_negative;
  wire loop_go_down = !loop_step_zero && (loop_iter_word_q != 8'd0) && loop_down_negative;
  wire loop_publish = loop_running_q && !loop_go_up && !loop_go_down && !loop_pending_q &&
      (loop_iter_word_q != loop_word_q);
  wire [11:0] loop_delay_load = (delay > GAIN_PIPE) ? delay - GAIN_PIPE : 12'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_settle_q         <= SETTLE[4:0];
      loop_fresh_q          <= 1'b1;
      loop_running_q        <= 1'b0;
      loop_pending_q        <= 1'b0;
      loop_gain_q           <= {GAIN_W{1'b0}};
      loop_applied_q        <= {GAIN_W{1'b0}};
      loop_iter_analog_q    <= {GAIN_W{1'b0}};
      loop_iter_word_q      <= 8'd0;
      loop_word_q           <= 8'd0;
      loop_pending_analog_q <= {GAIN_W{1'b0}};
      loop_countdown_q      <= 12'd0;
      loop_gain_limit_q     <= 1'b0;
      loop_evt_sat_q        <= 1'b0;
      loop_fast_state_q     <= 1'b0;
    end else if (!run) begin
      loop_settle_q     <= SETTLE[4:0];
      loop_fresh_q      <= 1'b1;
      loop_running_q    <= 1'b0;
      loop_pending_q    <= 1'b0;
      loop_word_q       <= init_word;
      loop_iter_word_q  <= init_word;
      loop_gain_limit_q <= 1'b0;
      loop_evt_sat_q    <= 1'b0;
      loop_fast_state_q <= 1'b0;
    end else begin
      loop_evt_sat_q <= 1'b0;

      // settle and initialize
      if (loop_fresh_q && !loop_running_q) begin
        loop_word_q      <= init_word;
        loop_iter_word_q <= init_word;
      end
      if (load) begin
        loop_settle_q  <= SETTLE[4:0];
        loop_running_q <= 1'b0;
      end else if (!loop_running_q && loop_settle_q != 5'd0) begin
        loop_settle_q <= loop_settle_q - 5'd1;
      end

      if (loop_init) begin
        loop_running_q     <= 1'b1;
        loop_fresh_q       <= 1'b0;
        loop_applied_q     <= loop_word_analog_q;
        loop_iter_analog_q <= loop_word_analog_q;
        loop_iter_word_q   <= loop_word_q;
        if (loop_fresh_q) loop_gain_q <= loop_word_analog_q;
      end

      // total gain
      if (loop_update_q) begin
        loop_fast_state_q <= loop_fast_q;
        if (loop_gain_next > loop_top_q) begin
          loop_gain_q       <= loop_top_q[GAIN_W-1:0];
          loop_gain_limit_q <= 1'b1;
          loop_evt_sat_q    <= 1'b1;
        end else if (loop_gain_next < DIG_MIN) begin
          loop_gain_q       <= DIG_MIN[GAIN_W-1:0];
          loop_gain_limit_q <= 1'b1;
          loop_evt_sat_q    <= 1'b1;
        end else begin
          loop_gain_q       <= loop_gain_next[GAIN_W-1:0];
          loop_gain_limit_q <= 1'b0;
        end
      end

      // analog word, one step per clock
      if (loop_running_q && !load) begin
        if (loop_go_up) begin
          loop_iter_word_q   <= loop_iter_word_q + 8'd1;
          loop_iter_analog_q <= loop_iter_analog_q + loop_step_q;
        end else if (loop_go_down) begin
          loop_iter_word_q   <= loop_iter_word_q - 8'd1;
          loop_iter_analog_q <= loop_iter_analog_q - loop_step_q;
        end
      end

      // send the word now, compensate later
      if (loop_publish && !load) begin
        loop_word_q           <= loop_iter_word_q;
        loop_pending_q        <= 1'b1;
        loop_pending_analog_q <= loop_iter_analog_q;
        loop_countdown_q      <= loop_delay_load;
      end else if (loop_pending_q) begin
        if (loop_countdown_q == 12'd0) begin
          loop_pending_q <= 1'b0;
          loop_applied_q <= loop_pending_analog_q;
        end else begin
          loop_countdown_q <= loop_countdown_q - 12'd1;
        end
      end
    end
  end

  // digital gain, rounded to 1/256 in log2
  wire signed [GAIN_W:0] loop_digital = {loop_gain_q[GAIN_W-1], loop_gain_q} -
      {loop_applied_q[GAIN_W-1], loop_applied_q};
  wire loop_digital_up = loop_digital[DIG_DROP-1] &&
      ((|loop_digital[DIG_DROP-2:0]) || loop_digital[DIG_DROP]);
  wire signed [ROUND_W-1:0] loop_digital_round = {
    loop_digital[GAIN_W], loop_digital[GAIN_W:DIG_DROP]
  } + {{(GAIN_W - DIG_DROP + 1) {1'b0}}, loop_digital_up};

  reg signed [DIG_W-1:0] loop_dig_q;
  reg loop_dig_limit_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_dig_q       <= {DIG_W{1'b0}};
      loop_dig_limit_q <= 1'b0;
    end else if (!run || loop_fresh_q) begin
      loop_dig_q       <= {DIG_W{1'b0}};
      loop_dig_limit_q <= 1'b0;
    end else if (loop_digital_round > DIG_TOP) begin
      loop_dig_q       <= DIG_TOP[DIG_W-1:0];
      loop_dig_limit_q <= 1'b1;
    end else if (loop_digital_round < DIG_BOTTOM) begin
      loop_dig_q       <= DIG_BOTTOM[DIG_W-1:0];
      loop_dig_limit_q <= 1'b1;
    end else begin
      loop_dig_q       <= loop_digital_round[DIG_W-1:0];
      loop_dig_limit_q <= 1'b0;
    end
  end

  wire [16:0] loop_mantissa;

  rbx_agc_exp2_rom u_exp2 (
      .index(loop_dig_q[DIG_DROP-1:0]),
      .data (loop_mantissa)
  );

  reg signed [17:0] loop_mant_q;
  reg signed [ 2:0] loop_exp_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_mant_q <= 18'sd65536;
      loop_exp_q  <= 3'sd0;
    end else begin
      loop_mant_q <= {1'b0, loop_mantissa};
      loop_exp_q  <= loop_dig_q[DIG_W-1:DIG_DROP];
    end
  end

  assign gain_word = loop_word_q;
  assign gain_mant = loop_mant_q;
  assign gain_exp = loop_exp_q;
  assign evt_sat = loop_evt_sat_q;
  assign total_gain = loop_gain_q;
  assign digital_gain = loop_dig_q;
  assign running = loop_running_q;
  assign fast = loop_fast_state_q;
  assign pending = loop_pending_q;
  assign gain_limit = loop_gain_limit_q;
  assign digital_limit = loop_dig_limit_q;
  assign word_limit = (loop_iter_word_q == 8'd0) || (loop_iter_word_q == WORD_MAX);

endmodule
