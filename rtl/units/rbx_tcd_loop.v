// Normalized second-order loop of the telecommand demodulator
//
// The Costas loop and the DTTL each use one copy. At every dump the raw error is multiplied by the
// reciprocal of a low-passed amplitude, so the loop gain does not follow the signal level. The
// amplitude is loaded from the first full dump after an enable or a carrier drop, and the error stays
// zero until the reciprocal of that load is ready, so the first updates run at the designed gain.
// A full dump more than four times the amplitude restarts the amplitude in the same way.
// Then PRESETS rounds of eight errors step the NCO phase by their mean (PRESET_GAIN words per unit
// error) instead of driving the loop, each only if the eight agree within 0.75, so noise does not.
// While loop_hold is high the error is zero, so the integrator holds. The integrator and the
// proportional term are frequency words with 24 fraction bits, so coefficient commits are bumpless.
// All products (error, aid, the scaled soft value, both gains and a preset) go to one multiplier on
// consecutive clocks after the dump. The multiplier sits outside and serves both loops, so a dump waits
// while the other loop feeds it.
module rbx_tcd_loop #(
    parameter integer PRESETS = 0,
    parameter integer PRESET_GAIN = 0,
    parameter integer MUL_WAIT = 0
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        loop_en,
    input  wire        loop_hold,
    input  wire        dump_valid,
    input  wire        dump_amp_update,
    input  wire [24:0] dump_error,
    input  wire [23:0] dump_amp,
    input  wire [23:0] dump_start_big,
    // verilator lint_off UNUSEDSIGNAL
    // the two low bits fall off in the quarter
    input  wire [23:0] dump_start_small,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [23:0] dump_scale,
    input  wire [39:0] loop_nominal,
    input  wire [21:0] loop_k1,
    input  wire [21:0] loop_k2,
    input  wire        loop_aid_en,
    input  wire [23:0] loop_aid_ratio,
    input  wire [39:0] cpll_freq,
    input  wire [ 3:0] loop_amp_shift,
    input  wire [23:0] loop_amp_floor,
    output wire [39:0] loop_freq,
    output wire        loop_update,
    output wire [23:0] loop_amplitude,
    output wire [23:0] loop_error,
    output wire        loop_error_live,
    output wire [23:0] loop_recip,
    output wire [63:0] loop_integ,
    output wire [39:0] loop_phase_step,
    output wire        loop_phase_step_valid,
    output wire [ 5:0] loop_soft,
    output wire        loop_soft_valid,
    output wire        loop_sat,
    input  wire        loop_mul_blocked,
    output wire        loop_mul_busy,
    output wire        loop_mul_claim,
    output wire [39:0] loop_mul_a,
    output wire [23:0] loop_mul_b,
    input  wire [63:0] loop_mul_p
);

  // verilator lint_off UNUSEDPARAM
  // the include file defines more names than this module uses
  `include "rbx_tcd_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer DW = RBX_TCD_DUMP_W;
  localparam integer AF = RBX_TCD_AMP_FRAC;
  localparam integer A_W = DW + AF;
  localparam integer EW = RBX_TCD_ERR_W;
  localparam integer RW = RBX_TCD_RECIP_W;
  localparam integer IW = RBX_TCD_INT_W;
  localparam integer IF = RBX_TCD_INT_FRAC;
  localparam integer MUL_A = 40;
  localparam integer MUL_B = 24;
  localparam integer MUL_P = MUL_A + MUL_B;
  localparam integer TW = IW + 2;
  localparam [MUL_A-1:0] PRESET_WORD = {{(MUL_A - 32) {1'b0}}, PRESET_GAIN[31:0]};

  // Right shift by s >= 1 with the convergent round-up bit kept apart, so that the shift and the
  // increment fall in different clocks. The bit is the guard bit, and with it either a sticky bit
  // below or an odd quotient.
  // verilator lint_off UNUSEDSIGNAL
  // only the guard bit and the one above it are read from the shifted value
  function automatic round_up(input [TW-1:0] value, input integer shift);
    reg [TW-1:0] from_guard;
    reg [TW-1:0] below;
    begin
      from_guard = value >> (shift - 1);
      below = value << (TW - shift + 1);
      round_up = from_guard[0] & ((|below) | from_guard[1]);
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // the product with the sign repeated to TW bits
  // verilator lint_off UNUSEDSIGNAL
  // a mantissa times the error is below 2^39, so the bits above 40 only repeat the sign
  function automatic signed [TW-1:0] widen(input signed [MUL_P-1:0] product);
    widen = {{(TW - MUL_P) {product[MUL_P-1]}}, product};
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Dumps taken by the loop. The first dump after an enable or a carrier drop began before it, so it
  // is passed over.
  reg  loop_skip_q;
  wire loop_take = dump_valid & ~loop_skip_q & ~loop_hold;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_skip_q <= 1'b1;
    end else if (!loop_en || loop_hold) begin
      loop_skip_q <= 1'b1;
    end else if (dump_valid) begin
      loop_skip_q <= 1'b0;
    end
  end

  // Amplitude filter, 8 fraction bits below the dump LSB. The difference, the shifted step with its
  // round-up bit, and the sum each take a clock. The first full dump loads the filter with its start
  // value, big + small / 4. Its inputs are taken in the clock after the dump, because the caller forms
  // them from the dumps of the strobe clock, and the sum is formed in the clock after that.
  reg signed [A_W-1:0] loop_amp_q;
  reg signed [A_W:0] loop_amp_diff_q;
  reg signed [A_W:0] loop_amp_step_q;
  reg loop_amp_up_q;
  reg [DW-1:0] loop_amp_start_q;
  reg [DW-1:0] loop_start_big_q;
  reg [DW-3:0] loop_start_quarter_q;
  wire [DW:0] loop_start_sum = {1'b0, loop_start_big_q} + {3'b000, loop_start_quarter_q};
  wire [DW-1:0] loop_start_max = {1'b0, {(DW - 1) {1'b1}}};
  wire [DW-1:0] loop_start = (loop_start_sum > {1'b0, loop_start_max}) ? loop_start_max :
      loop_start_sum[DW-1:0];
  reg [2:0] loop_amp_go_q;
  reg loop_amp_loaded_q;
  reg loop_restart_q;
  wire signed [A_W:0] loop_amp_diff = {dump_amp[DW-1], dump_amp, {AF{1'b0}}} - {loop_amp_q[A_W-1], loop_amp_q};
  wire [3:0] loop_amp_shift_used = loop_amp_shift;
  wire signed [A_W:0] loop_amp_quo = loop_amp_diff_q >>> loop_amp_shift_used;
  wire [TW-1:0] loop_amp_diff_wide = {{(TW - A_W - 1) {loop_amp_diff_q[A_W]}}, loop_amp_diff_q};
  wire [3:0] loop_amp_shift_nz = (loop_amp_shift_used == 4'd0) ? 4'd1 : loop_amp_shift_used;
  wire loop_amp_up = (loop_amp_shift_used != 4'd0) && round_up(
      loop_amp_diff_wide, {28'd0, loop_amp_shift_nz}
  );
  // verilator lint_off UNUSEDSIGNAL
  // the filter output lies between its old value and the input, so the top bits repeat the sign
  wire signed [A_W+1:0] loop_amp_next = {{2{loop_amp_q[A_W-1]}}, loop_amp_q} +
      {loop_amp_step_q[A_W], loop_amp_step_q} + {{(A_W + 1) {1'b0}}, loop_amp_up_q};
  // verilator lint_on UNUSEDSIGNAL

  reg signed [DW:0] loop_el_q;
  wire signed [DW-1:0] loop_amp_int = loop_amp_q[A_W-1:AF];
  wire [DW-1:0] loop_amp_mag = loop_amp_int[DW-1] ? -loop_amp_int : loop_amp_int;

  // A signal that comes in on an amplitude that followed noise would run the loop at up to 128
  // times its gain. A start value above four times the amplitude therefore drops the update of its
  // dump and leaves the filter to be loaded again from the next full dump.
  wire loop_amp_jump = loop_amp_go_q[2] & loop_amp_loaded_q &
      ({2'b00, loop_amp_start_q} > {loop_amp_mag, 2'b00});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_amp_q           <= {A_W{1'b0}};
      loop_amp_diff_q      <= {(A_W + 1) {1'b0}};
      loop_amp_step_q      <= {(A_W + 1) {1'b0}};
      loop_amp_up_q        <= 1'b0;
      loop_amp_start_q     <= {DW{1'b0}};
      loop_start_big_q     <= {DW{1'b0}};
      loop_start_quarter_q <= {(DW - 2) {1'b0}};
      loop_amp_go_q        <= 3'b000;
      loop_amp_loaded_q    <= 1'b0;
      loop_restart_q       <= 1'b0;
      loop_el_q            <= {(DW + 1) {1'b0}};
    end else if (!loop_en) begin
      loop_amp_q           <= {A_W{1'b0}};
      loop_amp_diff_q      <= {(A_W + 1) {1'b0}};
      loop_amp_step_q      <= {(A_W + 1) {1'b0}};
      loop_amp_up_q        <= 1'b0;
      loop_amp_start_q     <= {DW{1'b0}};
      loop_start_big_q     <= {DW{1'b0}};
      loop_start_quarter_q <= {(DW - 2) {1'b0}};
      loop_amp_go_q        <= 3'b000;
      loop_amp_loaded_q    <= 1'b0;
      loop_restart_q       <= 1'b0;
      loop_el_q            <= {(DW + 1) {1'b0}};
    end else begin
      loop_amp_go_q   <= loop_hold ? 3'b000 : {loop_amp_go_q[1:0], loop_take & dump_amp_update};
      loop_restart_q  <= loop_amp_jump & ~loop_hold;
      loop_amp_step_q <= loop_amp_quo;
      loop_amp_up_q   <= loop_amp_up;
      if (dump_valid) begin
        loop_amp_diff_q <= loop_amp_diff;
        loop_el_q       <= dump_error;
      end
      if (loop_amp_go_q[0]) begin
        loop_start_big_q     <= dump_start_big;
        loop_start_quarter_q <= dump_start_small[DW-1:2];
      end
      if (loop_amp_go_q[1]) loop_amp_start_q <= loop_start;
      if (loop_hold || loop_amp_jump) begin
        loop_amp_loaded_q <= 1'b0;
      end else if (loop_amp_go_q[1] && loop_amp_loaded_q) begin
        loop_amp_q <= loop_amp_next[A_W-1:0];
      end else if (loop_amp_go_q[2] && !loop_amp_loaded_q) begin
        loop_amp_loaded_q <= 1'b1;
        loop_amp_q        <= {loop_amp_start_q, {AF{1'b0}}};
      end
    end
  end

  reg signed [DW-1:0] loop_scale_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_scale_q <= {DW{1'b0}};
    end else if (dump_valid) begin
      loop_scale_q <= dump_scale;
    end
  end

  // Reciprocal of the amplitude magnitude, rerun continuously. The divisor is registered, so a
  // division sees the load one clock after it.
  wire [DW-1:0] loop_floor = (loop_amp_floor < RBX_TCD_AMP_FLOOR_MIN[DW-1:0]) ? RBX_TCD_AMP_FLOOR_MIN[DW-1:0] : loop_amp_floor;
  reg [DW-1:0] loop_den_q;
  reg loop_den_loaded_q;
  wire loop_div_busy;
  wire loop_div_done;
  wire [RBX_TCD_RECIP_NUM_W-1:0] loop_div_quo;
  reg loop_div_start;
  reg [RW-1:0] loop_recip_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_den_q        <= {DW{1'b0}};
      loop_den_loaded_q <= 1'b0;
    end else begin
      loop_den_q        <= (loop_amp_mag < loop_floor) ? loop_floor : loop_amp_mag;
      loop_den_loaded_q <= loop_amp_loaded_q & ~loop_hold;
    end
  end

  rbx_divu #(
      .NUM_W(RBX_TCD_RECIP_NUM_W),
      .DEN_W(DW),
      .BITS_PER_CLK(1)
  ) u_recip (
      .clk  (clk),
      .rst_n(rst_n),
      .start(loop_div_start),
      .num  ({1'b1, {(RBX_TCD_RECIP_NUM_W - 1) {1'b0}}}),
      .den  (loop_den_q),
      .busy (loop_div_busy),
      .done (loop_div_done),
      .quo  (loop_div_quo),
      // verilator lint_off PINCONNECTEMPTY
      .rem  ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // The reciprocal is ready once a division that started after the load has finished.
  reg loop_div_loaded_q;
  reg loop_ready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_div_start    <= 1'b0;
      loop_div_loaded_q <= 1'b0;
      loop_ready_q      <= 1'b0;
      loop_recip_q      <= {RW{1'b0}};
    end else begin
      loop_div_start <= loop_en & ~loop_div_busy & ~loop_div_start;
      if (loop_restart_q) loop_div_loaded_q <= 1'b0;
      else if (loop_div_start) loop_div_loaded_q <= loop_den_loaded_q;
      if (!loop_en || loop_hold || loop_restart_q) loop_ready_q <= 1'b0;
      else if (loop_div_done) loop_ready_q <= loop_div_loaded_q;
      if (loop_div_done) begin
        if (|loop_div_quo[RBX_TCD_RECIP_NUM_W-1:RW-1]) loop_recip_q <= {1'b0, {(RW - 1) {1'b1}}};
        else loop_recip_q <= loop_div_quo[RW-1:0];
      end
    end
  end

  // product schedule after each dump
  localparam integer LAST_STEP = 20;
  reg [4:0] loop_step_q;
  reg loop_use_q;
  reg [1:0] loop_rounds_q;
  reg [2:0] loop_gather_q;
  reg loop_preset_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_use_q    <= 1'b0;
      loop_preset_q <= 1'b0;
    end else if (dump_valid) begin
      loop_use_q    <= loop_en & loop_ready_q & loop_take;
      loop_preset_q <= loop_en & loop_ready_q & loop_take & (loop_rounds_q != 2'd0);
    end else if (loop_restart_q) begin
      loop_use_q    <= 1'b0;
      loop_preset_q <= 1'b0;
    end
  end

  // preset rounds left after the start, and errors gathered in the round
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_rounds_q <= 2'd0;
      loop_gather_q <= 3'd0;
    end else if (!loop_en || !loop_ready_q) begin
      loop_rounds_q <= PRESETS[1:0];
      loop_gather_q <= 3'd0;
    end else if (loop_step_q == 5'd7 && loop_preset_q) begin
      loop_gather_q <= loop_gather_q + 3'd1;
      if (loop_gather_q == 3'd7) loop_rounds_q <= loop_rounds_q - 2'd1;
    end
  end

  // The operands go in at steps 1 to 9. A dump waits MUL_WAIT clocks, and then as long as the
  // other loop is in those steps. The two loops must not both wait for each other, so one of them
  // is blocked only by the other's steps, and the other also by its start.
  reg loop_pend_q;
  reg [1:0] loop_wait_q;
  wire loop_due = (MUL_WAIT == 0) ? (dump_valid | loop_pend_q) : (loop_pend_q && loop_wait_q == 2'd0);
  wire loop_go = loop_en & loop_due & ~loop_mul_blocked;
  wire loop_feeding = (loop_step_q != 5'd0) && (loop_step_q < 5'd9);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_step_q <= 5'd0;
      loop_pend_q <= 1'b0;
      loop_wait_q <= 2'd0;
    end else if (!loop_en) begin
      loop_step_q <= 5'd0;
      loop_pend_q <= 1'b0;
      loop_wait_q <= 2'd0;
    end else if (loop_go) begin
      loop_step_q <= 5'd1;
      loop_pend_q <= 1'b0;
    end else begin
      if (dump_valid) begin
        loop_pend_q <= 1'b1;
        loop_wait_q <= MUL_WAIT[1:0];
      end else if (loop_wait_q != 2'd0) begin
        loop_wait_q <= loop_wait_q - 2'd1;
      end
      if (loop_step_q != 5'd0) begin
        loop_step_q <= (loop_step_q == LAST_STEP[4:0]) ? 5'd0 : loop_step_q + 5'd1;
      end
    end
  end

  // errors of a preset round
  reg signed [EW+2:0] loop_gather_sum_q;
  reg signed [EW-1:0] loop_gather_min_q;
  reg signed [EW-1:0] loop_gather_max_q;
  // verilator lint_off UNUSEDSIGNAL
  // the mean of eight errors fits the error width
  wire signed [EW-1:0] loop_gather_mean = loop_gather_sum_q[EW+2:3];
  // verilator lint_on UNUSEDSIGNAL

  // multiplier operands, zero outside the steps that feed it
  reg signed [MUL_A-1:0] loop_op_a;
  reg signed [MUL_B-1:0] loop_op_b;
  reg signed [EW-1:0] loop_err_q;
  // verilator lint_off UNUSEDSIGNAL
  // the reciprocal is below 2^23, so its negation fits the 24-bit operand
  wire signed [RW:0] loop_recip_signed = loop_amp_q[A_W-1] ? -$signed(
      {1'b0, loop_recip_q}
  ) : $signed(
      {1'b0, loop_recip_q}
  );
  // verilator lint_on UNUSEDSIGNAL

  always @(*) begin
    loop_op_a = {MUL_A{1'b0}};
    loop_op_b = {MUL_B{1'b0}};
    case (loop_step_q)
      5'd1: begin
        loop_op_a = {{(MUL_A - DW - 1) {loop_el_q[DW]}}, loop_el_q};
        loop_op_b = loop_recip_signed[MUL_B-1:0];
      end
      5'd2: begin
        loop_op_a = cpll_freq;
        loop_op_b = loop_aid_ratio;
      end
      5'd3: begin
        loop_op_a = {{(MUL_A - DW) {loop_scale_q[DW-1]}}, loop_scale_q};
        loop_op_b = loop_recip_signed[MUL_B-1:0];
      end
      5'd7: begin
        loop_op_a = {{(MUL_A - 16) {1'b0}}, loop_k1[15:0]};
        loop_op_b = loop_preset_q ? {EW{1'b0}} : loop_err_q;
      end
      5'd8: begin
        loop_op_a = {{(MUL_A - 16) {1'b0}}, loop_k2[15:0]};
        loop_op_b = loop_preset_q ? {EW{1'b0}} : loop_err_q;
      end
      5'd9: begin
        loop_op_a = PRESET_WORD;
        loop_op_b = loop_gather_mean;
      end
      default: ;
    endcase
  end

  // Products leave the four-stage multiplier four clocks after they enter it. Each is shifted with its round-up
  // bit kept apart in the clock it leaves, and the bit is added in the next one: the error (E - L) / |A|
  // with 16 fraction bits at step 5, the aid at step 6, the soft value at step 7 and the two loop terms
  // at steps 11 and 12. The aid and the loop terms carry their bit on into the sums that take them.
  wire signed [TW-1:0] loop_p_wide = widen(loop_mul_p);
  reg signed [TW-1:0] loop_quo_q;
  reg loop_up_q;
  reg [5:0] loop_shift;
  reg signed [TW-1:0] loop_quo;
  reg loop_up;

  always @(*) begin
    case (loop_step_q)
      5'd5: loop_shift = 6'd13;
      5'd6: loop_shift = RBX_TCD_AID_FRAC[5:0];
      5'd7: loop_shift = RBX_TCD_RECIP_NUM_W[5:0] - 6'd4;
      5'd11: loop_shift = loop_k1[21:16];
      5'd12: loop_shift = loop_k2[21:16];
      default: loop_shift = 6'd13;
    endcase
  end

  // A loop term is the mantissa product times 2^(IF - shift): a left shift up to IF, a rounded right
  // shift beyond it. The product is below 2^39 in magnitude, so TW bits hold every left shift.
  wire loop_term_step = (loop_step_q == 5'd11) || (loop_step_q == 5'd12);
  wire loop_left = loop_term_step && (loop_shift <= IF[5:0]);
  wire [5:0] loop_left_by = IF[5:0] - loop_shift;
  wire [5:0] loop_right_by = loop_term_step ? loop_shift - IF[5:0] : loop_shift;

  always @(*) begin
    if (loop_left) begin
      loop_quo = loop_p_wide <<< loop_left_by;
      loop_up  = 1'b0;
    end else begin
      loop_quo = loop_p_wide >>> loop_right_by;
      loop_up  = round_up(loop_p_wide, {26'd0, loop_right_by});
    end
  end

  // bounds of the error and the soft value
  localparam integer SW = RBX_TCD_SOFT_W;
  localparam [SW-1:0] SOFT_MAX = RBX_TCD_SOFT_MAX[SW-1:0];
  localparam signed [EW-1:0] ERR_MAX = {1'b0, {(EW - 1) {1'b1}}};
  localparam signed [TW-1:0] ERR_TOP = {{(TW - EW) {1'b0}}, ERR_MAX};
  localparam signed [TW-1:0] SOFT_TOP = {{(TW - SW) {1'b0}}, SOFT_MAX};
  wire signed [TW-1:0] loop_top = (loop_step_q == 5'd6) ? ERR_TOP : SOFT_TOP;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_quo_q <= {TW{1'b0}};
      loop_up_q  <= 1'b0;
    end else begin
      loop_quo_q <= loop_quo;
      loop_up_q  <= loop_up;
    end
  end

  // The rounded value and its bounds, taken from the quotient and the round-up bit: above the top,
  // or below minus the top.
  wire signed [EW-1:0] loop_rounded = loop_quo_q[EW-1:0] + {{(EW - 1) {1'b0}}, loop_up_q};
  wire loop_above = (loop_quo_q > loop_top) | ((loop_quo_q == loop_top) & loop_up_q);
  wire loop_below = (loop_quo_q < -loop_top - 1) | ((loop_quo_q == -loop_top - 1) & ~loop_up_q);

  // Limits of the proportional term and the integrator, a quarter and 1/128 of the nominal word,
  // so the NCO word stays within 26 percent of it. Without them one error normalized by an amplitude
  // loaded from noise can take the symbol word to zero, and the DTTL, which updates only when a
  // symbol closes, never moves it again. A value is in range when its whole words lie from -L - 1
  // to L, so both ends are plain wiring of L.
  localparam integer WW = TW - IF;
  wire signed [WW-1:0] loop_prop_top = {4'd0, loop_nominal[39:2]};
  wire signed [WW-1:0] loop_prop_bottom = ~loop_prop_top;
  wire signed [IW-1:0] loop_prop_max = {loop_prop_top[IW-IF-1:0], {IF{1'b1}}};
  wire signed [IW-1:0] loop_prop_min = {loop_prop_bottom[IW-IF-1:0], {IF{1'b0}}};
  wire signed [WW-1:0] loop_int_top = {9'd0, loop_nominal[39:7]};
  wire signed [WW-1:0] loop_int_bottom = ~loop_int_top;
  wire signed [IW-1:0] loop_int_max = {loop_int_top[IW-IF-1:0], {IF{1'b1}}};
  wire signed [IW-1:0] loop_int_min = {loop_int_bottom[IW-IF-1:0], {IF{1'b0}}};

  // A quotient that rounds up comes from a right shift, so it is below 2^38 and under the lowest
  // limit (the nominal word is at least 68719), and its round-up bit can be left out of the test.
  wire signed [WW-1:0] loop_quo_words = loop_quo_q[TW-1:IF];
  wire loop_prop_high = loop_quo_words > loop_prop_top;
  wire loop_prop_low = loop_quo_words < loop_prop_bottom;
  wire loop_prop_over = loop_prop_high | loop_prop_low;
  wire signed [IW-1:0] loop_prop_limit = loop_prop_low ? loop_prop_min : loop_prop_max;

  // soft value: 8 (dump / amplitude), limited to plus or minus 31 and never zero
  reg [SW-1:0] loop_soft_q;
  reg loop_soft_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_soft_q       <= {SW{1'b0}};
      loop_soft_valid_q <= 1'b0;
    end else begin
      loop_soft_valid_q <= loop_en && (loop_step_q == 5'd8);
      // A soft value that rounds to zero keeps the sign of the dump, so the hard decision is always the
      // sign of the dump itself.
      if (loop_step_q == 5'd8) begin
        if (loop_above) loop_soft_q <= SOFT_MAX;
        else if (loop_below) loop_soft_q <= -SOFT_MAX;
        else if (loop_rounded[SW-1:0] == {SW{1'b0}})
          loop_soft_q <= loop_scale_q[DW-1] ? {SW{1'b1}} : {{(SW - 1) {1'b0}}, 1'b1};
        else loop_soft_q <= loop_rounded[SW-1:0];
      end
    end
  end

  localparam integer BH = 22;
  reg loop_err_live_q;
  reg signed [IW-1:0] loop_prop_q;
  reg loop_prop_up_q;
  reg signed [IW-1:0] loop_int_q;
  reg signed [41:0] loop_aid_q;
  reg loop_aid_up_q;
  reg signed [43:0] loop_base_q;
  reg [BH:0] loop_base_lo_q;
  reg [39:0] loop_freq_q;
  reg loop_update_q;
  reg loop_sat_q;

  // The wide sums are split in two halves of HW bits, each in a clock of its own, with the carry
  // registered between them: the integrator plus the k2 term at steps 14 and 15, and the new
  // integrator plus the proportional term at steps 17 and 18. The addend register holds the k2 term
  // first and the proportional term from step 16, and its round-up bit goes in as the carry of the
  // low half.
  // The terms are below 2^63 (a 16-bit mantissa times an error below 2^23, times at most 2^24), and
  // the output word is below 2^41.
  localparam integer HW = TW / 2;
  reg signed [TW-1:0] loop_sum_b_q;
  reg loop_sum_up_q;
  reg [HW-1:0] loop_sum_lo_q;
  reg loop_sum_carry_q;
  reg signed [TW-1:0] loop_sum_q;
  wire signed [TW-1:0] loop_int_ext = {{(TW - IW) {loop_int_q[IW-1]}}, loop_int_q};
  wire signed [TW-1:0] loop_prop_ext = {{(TW - IW) {loop_prop_q[IW-1]}}, loop_prop_q};
  wire [HW:0] loop_sum_lo = {1'b0, loop_int_ext[HW-1:0]} + {1'b0, loop_sum_b_q[HW-1:0]} +
      {{HW{1'b0}}, loop_sum_up_q};
  wire [TW-HW-1:0] loop_sum_hi = loop_int_ext[TW-1:HW] + loop_sum_b_q[TW-1:HW] +
      {{(TW - HW - 1) {1'b0}}, loop_sum_carry_q};
  wire signed [TW-1:0] loop_sum_full = {loop_sum_hi, loop_sum_lo_q};
  wire signed [WW-1:0] loop_sum_words = loop_sum_q[TW-1:IF];
  wire loop_int_high = loop_sum_words > loop_int_top;
  wire loop_int_low = loop_sum_words < loop_int_bottom;
  wire signed [IW-1:0] loop_int_next = loop_int_high ? loop_int_max :
      loop_int_low ? loop_int_min : loop_sum_q[IW-1:0];

  // The NCO word F0 + aid + round((I + P) 2^-24) is also summed in halves, the base word F0 + aid at
  // steps 8 and 9 and the word at steps 19 and 20. The round-up bits of the aid and of the control
  // term go in as the carries of the low halves.
  // verilator lint_off UNUSEDSIGNAL
  // (I + P) 2^-24 fits 42 bits
  wire signed [TW-1:0] loop_ctrl_quo = loop_sum_q >>> IF;
  // verilator lint_on UNUSEDSIGNAL
  wire loop_ctrl_up = round_up(loop_sum_q, IF);
  reg [41-BH:0] loop_ctrl_hi_q;
  reg [BH:0] loop_freq_lo_q;
  wire [43:0] loop_nominal_ext = {4'd0, loop_nominal};
  wire [43:0] loop_aid_ext = {{2{loop_aid_q[41]}}, loop_aid_q};
  wire [BH:0] loop_base_lo = {1'b0, loop_aid_ext[BH-1:0]} + {1'b0, loop_nominal_ext[BH-1:0]} +
      {{BH{1'b0}}, loop_aid_up_q};
  wire [43-BH:0] loop_base_hi = loop_aid_ext[43:BH] + loop_nominal_ext[43:BH] +
      {{(43 - BH) {1'b0}}, loop_base_lo_q[BH]};
  wire [BH:0] loop_freq_lo = {1'b0, loop_ctrl_quo[BH-1:0]} + {1'b0, loop_base_q[BH-1:0]} +
      {{BH{1'b0}}, loop_ctrl_up};
  wire [43-BH:0] loop_ctrl_hi_ext = {{2{loop_ctrl_hi_q[41-BH]}}, loop_ctrl_hi_q};
  wire [43-BH:0] loop_freq_hi = loop_ctrl_hi_ext + loop_base_q[43:BH] +
      {{(43 - BH) {1'b0}}, loop_freq_lo_q[BH]};
  wire loop_freq_neg = loop_freq_hi[43-BH];
  wire loop_freq_over = ~loop_freq_neg & (|loop_freq_hi[42-BH:40-BH]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_err_q       <= {EW{1'b0}};
      loop_err_live_q  <= 1'b0;
      loop_sum_b_q     <= {TW{1'b0}};
      loop_sum_up_q    <= 1'b0;
      loop_sum_lo_q    <= {HW{1'b0}};
      loop_sum_carry_q <= 1'b0;
      loop_sum_q       <= {TW{1'b0}};
      loop_ctrl_hi_q   <= {(42 - BH) {1'b0}};
      loop_freq_lo_q   <= {(BH + 1) {1'b0}};
      loop_prop_q      <= {IW{1'b0}};
      loop_prop_up_q   <= 1'b0;
      loop_int_q       <= {IW{1'b0}};
      loop_aid_q       <= 42'd0;
      loop_aid_up_q    <= 1'b0;
      loop_base_lo_q   <= {(BH + 1) {1'b0}};
      loop_base_q      <= 44'd0;
      loop_freq_q      <= 40'd0;
      loop_update_q    <= 1'b0;
      loop_sat_q       <= 1'b0;
    end else if (!loop_en) begin
      loop_err_q       <= {EW{1'b0}};
      loop_err_live_q  <= 1'b0;
      loop_sum_b_q     <= {TW{1'b0}};
      loop_sum_up_q    <= 1'b0;
      loop_sum_lo_q    <= {HW{1'b0}};
      loop_sum_carry_q <= 1'b0;
      loop_sum_q       <= {TW{1'b0}};
      loop_ctrl_hi_q   <= {(42 - BH) {1'b0}};
      loop_freq_lo_q   <= {(BH + 1) {1'b0}};
      loop_prop_q      <= {IW{1'b0}};
      loop_prop_up_q   <= 1'b0;
      loop_int_q       <= {IW{1'b0}};
      loop_aid_q       <= 42'd0;
      loop_aid_up_q    <= 1'b0;
      loop_base_lo_q   <= {(BH + 1) {1'b0}};
      loop_base_q      <= 44'd0;
      loop_freq_q      <= loop_nominal;
      loop_update_q    <= 1'b0;
      loop_sat_q       <= 1'b0;
    end else begin
      loop_update_q    <= 1'b0;
      loop_sat_q       <= 1'b0;
      loop_sum_lo_q    <= loop_sum_lo[HW-1:0];
      loop_sum_carry_q <= loop_sum_lo[HW];
      case (loop_step_q)
        5'd6: begin
          loop_err_live_q <= loop_use_q & ~loop_preset_q;
          if (!loop_use_q) begin
            loop_err_q <= {EW{1'b0}};
          end else if (loop_above) begin
            loop_err_q <= ERR_MAX;
            loop_sat_q <= 1'b1;
          end else if (loop_below) begin
            loop_err_q <= -ERR_MAX;
            loop_sat_q <= 1'b1;
          end else begin
            loop_err_q <= loop_rounded[EW-1:0];
          end
        end
        5'd7: begin
          // |cpll_freq * ratio| < 2^62, so the aid is below 2^30 words
          loop_aid_q    <= loop_aid_en ? loop_quo_q[41:0] : 42'd0;
          loop_aid_up_q <= loop_aid_en & loop_up_q;
        end
        5'd8: begin
          loop_base_lo_q <= loop_base_lo;
        end
        5'd9: begin
          loop_base_q <= {loop_base_hi, loop_base_lo_q[BH-1:0]};
        end
        5'd12: begin
          loop_prop_q    <= loop_prop_over ? loop_prop_limit : loop_quo_q[IW-1:0];
          loop_prop_up_q <= ~loop_prop_over & loop_up_q;
          loop_sat_q     <= loop_prop_over;
        end
        5'd13: begin
          loop_sum_b_q  <= loop_quo_q;
          loop_sum_up_q <= loop_up_q;
        end
        5'd15: begin
          loop_sum_q <= loop_sum_full;
        end
        5'd16: begin
          loop_int_q    <= loop_int_next;
          loop_sat_q    <= loop_int_high | loop_int_low;
          loop_sum_b_q  <= loop_prop_ext;
          loop_sum_up_q <= loop_prop_up_q;
        end
        5'd18: begin
          loop_sum_q <= loop_sum_full;
        end
        5'd19: begin
          loop_ctrl_hi_q <= loop_ctrl_quo[41:BH];
          loop_freq_lo_q <= loop_freq_lo;
        end
        5'd20: begin
          loop_update_q <= 1'b1;
          if (loop_freq_neg) begin
            loop_freq_q <= 40'd0;
            loop_sat_q  <= 1'b1;
          end else if (loop_freq_over) begin
            loop_freq_q <= {40{1'b1}};
            loop_sat_q  <= 1'b1;
          end else begin
            loop_freq_q <= {loop_freq_hi[39-BH:0], loop_freq_lo_q[BH-1:0]};
          end
        end
        default: ;
      endcase
    end
  end

  // Phase step of a preset round: the mean of its eight errors times PRESET_GAIN, modulo a whole
  // cycle, taken only if the eight lie within 0.75 of each other.
  localparam signed [EW:0] SPREAD_MAX = 3 << (RBX_TCD_ERR_FRAC - 2);
  reg loop_preset_go_q;
  reg [39:0] loop_phase_step_q;
  reg loop_phase_step_valid_q;
  wire signed [EW:0] loop_gather_spread = {loop_gather_max_q[EW-1], loop_gather_max_q} -
      {loop_gather_min_q[EW-1], loop_gather_min_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_gather_sum_q       <= {(EW + 3) {1'b0}};
      loop_gather_min_q       <= {EW{1'b0}};
      loop_gather_max_q       <= {EW{1'b0}};
      loop_preset_go_q        <= 1'b0;
      loop_phase_step_q       <= 40'd0;
      loop_phase_step_valid_q <= 1'b0;
    end else begin
      if (loop_step_q == 5'd7 && loop_preset_q) begin
        if (loop_gather_q == 3'd0) begin
          loop_gather_sum_q <= {{3{loop_err_q[EW-1]}}, loop_err_q};
          loop_gather_min_q <= loop_err_q;
          loop_gather_max_q <= loop_err_q;
        end else begin
          loop_gather_sum_q <= loop_gather_sum_q + {{3{loop_err_q[EW-1]}}, loop_err_q};
          if (loop_err_q < loop_gather_min_q) loop_gather_min_q <= loop_err_q;
          if (loop_err_q > loop_gather_max_q) loop_gather_max_q <= loop_err_q;
        end
      end
      if (loop_step_q == 5'd8) begin
        loop_preset_go_q <= loop_preset_q && (loop_gather_q == 3'd0) &&
            (loop_gather_spread <= SPREAD_MAX);
      end
      loop_phase_step_valid_q <= loop_en && loop_preset_go_q && (loop_step_q == 5'd13);
      if (loop_step_q == 5'd13) loop_phase_step_q <= loop_mul_p[39:0];
    end
  end

  // Until the first update the nominal word drives the NCO, because the unit may have been enabled by
  // the same commit that brought the nominal word.
  reg loop_fresh_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_fresh_q <= 1'b1;
    end else if (!loop_en) begin
      loop_fresh_q <= 1'b1;
    end else if (loop_update_q) begin
      loop_fresh_q <= 1'b0;
    end
  end

  assign loop_freq             = loop_fresh_q ? loop_nominal : loop_freq_q;
  assign loop_update           = loop_update_q;
  assign loop_amplitude        = loop_amp_int;
  assign loop_error            = loop_err_q;
  assign loop_error_live       = loop_err_live_q;
  assign loop_recip            = loop_recip_q;
  assign loop_integ            = loop_int_q;
  assign loop_sat              = loop_sat_q;
  assign loop_soft             = loop_soft_q;
  assign loop_phase_step       = loop_phase_step_q;
  assign loop_phase_step_valid = loop_phase_step_valid_q;
  assign loop_soft_valid       = loop_soft_valid_q;
  assign loop_mul_busy         = loop_feeding;
  assign loop_mul_claim        = loop_go | loop_feeding;
  assign loop_mul_a            = loop_op_a;
  assign loop_mul_b            = loop_op_b;

endmodule
