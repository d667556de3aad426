// Normalized second-order loop of the telecommand demodulator
//
// The Costas loop and the DTTL each use one copy. At every dump the raw error is multiplied by the
// reciprocal of a low-passed amplitude, so the loop gain does not follow the signal level. The
// integrator and the proportional term are frequency words with 24 fraction bits, so coefficient
// commits are bumpless. All products (error, aid, the scaled soft value and both gains) share one
// multiplier on consecutive clocks after the dump.
module rbx_tcd_loop (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        loop_en,
    input  wire        dump_valid,
    input  wire        dump_amp_update,
    input  wire [24:0] dump_error,
    input  wire [23:0] dump_amp,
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
    output wire [23:0] loop_recip,
    output wire [63:0] loop_integ,
    output wire [ 5:0] loop_soft,
    output wire        loop_soft_valid,
    output wire        loop_sat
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
  localparam [IW-1:0] INT_MAX = {1'b0, {(IW - 1) {1'b1}}};
  localparam [IW-1:0] INT_MIN = {1'b1, {(IW - 1) {1'b0}}};

  // convergent arithmetic right shift
  function automatic signed [MUL_P+IF:0] shift_round(input signed [MUL_P+IF:0] value,
                                                     input integer shift);
    reg signed [MUL_P+IF:0] quo;
    reg [MUL_P+IF:0] rem;
    reg [MUL_P+IF:0] half;
    begin
      if (shift <= 0) begin
        shift_round = value;
      end else begin
        quo  = value >>> shift;
        rem  = value & ((({{(MUL_P + IF) {1'b0}}, 1'b1}) << shift) - 1'b1);
        half = {{(MUL_P + IF) {1'b0}}, 1'b1} << (shift - 1);
        if (rem > half || (rem == half && quo[0])) quo = quo + 1'b1;
        shift_round = quo;
      end
    end
  endfunction

  // loop term from a mantissa product: value * 2^(IF - shift). The product is below 2^39 in
  // magnitude, so TW bits hold every left shift and the rounding runs on TW bits only.
  localparam integer TW = IW + 2;

  function automatic signed [TW-1:0] term_round(input signed [TW-1:0] value, input integer shift);
    reg signed [TW-1:0] quo;
    reg [TW-1:0] rem;
    reg [TW-1:0] half;
    begin
      quo  = value >>> shift;
      rem  = value & ((({{(TW - 1) {1'b0}}, 1'b1}) << shift) - 1'b1);
      half = {{(TW - 1) {1'b0}}, 1'b1} << (shift - 1);
      if (rem > half || (rem == half && quo[0])) quo = quo + 1'b1;
      term_round = quo;
    end
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // a mantissa times the error is below 2^39, so the bits above 40 only repeat the sign
  function automatic signed [MUL_P+IF:0] loop_term(input signed [MUL_P-1:0] product,
                                                   input [5:0] shift_code);
    reg signed [TW-1:0] wide;
    reg signed [TW-1:0] term;
    integer shift;
    begin
      shift = {26'd0, shift_code};
      wide  = {{(TW - 41) {product[40]}}, product[40:0]};
      if (shift <= IF) term = wide <<< (IF - shift);
      else term = term_round(wide, shift - IF);
      loop_term = {{(MUL_P + IF + 1 - TW) {term[TW-1]}}, term};
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // amplitude filter step: convergent shift by 0 to 15
  function automatic signed [A_W:0] amp_round(input signed [A_W:0] value, input [3:0] shift_code);
    reg signed [A_W:0] quo;
    reg [A_W:0] rem;
    reg [A_W:0] half;
    integer shift;
    begin
      shift = {28'd0, shift_code};
      if (shift == 0) begin
        amp_round = value;
      end else begin
        quo  = value >>> shift;
        rem  = value & ((({{A_W{1'b0}}, 1'b1}) << shift) - 1'b1);
        half = {{A_W{1'b0}}, 1'b1} << (shift - 1);
        if (rem > half || (rem == half && quo[0])) quo = quo + 1'b1;
        amp_round = quo;
      end
    end
  endfunction

  // Amplitude filter, 8 fraction bits below the dump LSB. The difference, the rounded step and the sum
  // each take a clock, because the variable shift and the wide adds do not fit one clock together.
  reg signed [A_W-1:0] loop_amp_q;
  reg signed [A_W:0] loop_amp_diff_q;
  reg signed [A_W:0] loop_amp_step_q;
  reg [1:0] loop_amp_go_q;
  wire signed [A_W:0] loop_amp_diff = {dump_amp[DW-1], dump_amp, {AF{1'b0}}} - {loop_amp_q[A_W-1], loop_amp_q};
  wire signed [A_W:0] loop_amp_step = amp_round(loop_amp_diff_q, loop_amp_shift);
  // verilator lint_off UNUSEDSIGNAL
  // the filter output lies between its old value and the input, so the top bits repeat the sign
  wire signed [A_W+1:0] loop_amp_next = {{2{loop_amp_q[A_W-1]}}, loop_amp_q} + {loop_amp_step_q[A_W], loop_amp_step_q};
  // verilator lint_on UNUSEDSIGNAL

  reg signed [DW:0] loop_el_q;
  wire signed [DW-1:0] loop_amp_int = loop_amp_q[A_W-1:AF];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_amp_q      <= {A_W{1'b0}};
      loop_amp_diff_q <= {(A_W + 1) {1'b0}};
      loop_amp_step_q <= {(A_W + 1) {1'b0}};
      loop_amp_go_q   <= 2'b00;
      loop_el_q       <= {(DW + 1) {1'b0}};
    end else if (!loop_en) begin
      loop_amp_q      <= {A_W{1'b0}};
      loop_amp_diff_q <= {(A_W + 1) {1'b0}};
      loop_amp_step_q <= {(A_W + 1) {1'b0}};
      loop_amp_go_q   <= 2'b00;
      loop_el_q       <= {(DW + 1) {1'b0}};
    end else begin
      loop_amp_go_q   <= {loop_amp_go_q[0], dump_valid & dump_amp_update};
      loop_amp_step_q <= loop_amp_step;
      if (dump_valid) begin
        loop_amp_diff_q <= loop_amp_diff;
        loop_el_q       <= dump_error;
      end
      if (loop_amp_go_q[1]) loop_amp_q <= loop_amp_next[A_W-1:0];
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

  // reciprocal of the amplitude magnitude, rerun continuously
  wire [DW-1:0] loop_amp_mag = loop_amp_int[DW-1] ? -loop_amp_int : loop_amp_int;
  wire [DW-1:0] loop_floor = (loop_amp_floor < RBX_TCD_AMP_FLOOR_MIN[DW-1:0]) ? RBX_TCD_AMP_FLOOR_MIN[DW-1:0] : loop_amp_floor;
  wire [DW-1:0] loop_den = (loop_amp_mag < loop_floor) ? loop_floor : loop_amp_mag;
  wire loop_div_busy;
  wire loop_div_done;
  wire [RBX_TCD_RECIP_NUM_W-1:0] loop_div_quo;
  reg loop_div_start;
  reg [RW-1:0] loop_recip_q;

  rbx_divu #(
      .NUM_W(RBX_TCD_RECIP_NUM_W),
      .DEN_W(DW),
      .BITS_PER_CLK(1)
  ) u_recip (
      .clk  (clk),
      .rst_n(rst_n),
      .start(loop_div_start),
      .num  ({1'b1, {(RBX_TCD_RECIP_NUM_W - 1) {1'b0}}}),
      .den  (loop_den),
      .busy (loop_div_busy),
      .done (loop_div_done),
      .quo  (loop_div_quo),
      // verilator lint_off PINCONNECTEMPTY
      .rem  ()
      // verilator lint_on PINCONNECTEMPTY
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_div_start <= 1'b0;
      loop_recip_q   <= {RW{1'b0}};
    end else begin
      loop_div_start <= loop_en & ~loop_div_busy & ~loop_div_start;
      if (loop_div_done) begin
        if (|loop_div_quo[RBX_TCD_RECIP_NUM_W-1:RW-1]) loop_recip_q <= {1'b0, {(RW - 1) {1'b1}}};
        else loop_recip_q <= loop_div_quo[RW-1:0];
      end
    end
  end

  // product schedule after each dump
  reg [3:0] loop_step_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_step_q <= 4'd0;
    end else if (!loop_en) begin
      loop_step_q <= 4'd0;
    end else if (dump_valid) begin
      loop_step_q <= 4'd1;
    end else if (loop_step_q != 4'd0) begin
      loop_step_q <= (loop_step_q == 4'd13) ? 4'd0 : loop_step_q + 4'd1;
    end
  end

  // shared multiplier
  reg signed [MUL_A-1:0] loop_mul_a;
  reg signed [MUL_B-1:0] loop_mul_b;
  wire signed [MUL_P-1:0] loop_mul_p;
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
    loop_mul_a = {MUL_A{1'b0}};
    loop_mul_b = {MUL_B{1'b0}};
    case (loop_step_q)
      4'd1: begin
        loop_mul_a = {{(MUL_A - DW - 1) {loop_el_q[DW]}}, loop_el_q};
        loop_mul_b = loop_recip_signed[MUL_B-1:0];
      end
      4'd2: begin
        loop_mul_a = cpll_freq;
        loop_mul_b = loop_aid_ratio;
      end
      4'd3: begin
        loop_mul_a = {{(MUL_A - DW) {loop_scale_q[DW-1]}}, loop_scale_q};
        loop_mul_b = loop_recip_signed[MUL_B-1:0];
      end
      4'd5: begin
        loop_mul_a = {{(MUL_A - 16) {1'b0}}, loop_k1[15:0]};
        loop_mul_b = loop_err_q;
      end
      4'd6: begin
        loop_mul_a = {{(MUL_A - 16) {1'b0}}, loop_k2[15:0]};
        loop_mul_b = loop_err_q;
      end
      default: ;
    endcase
  end

  rbx_mul #(
      .A_W(MUL_A),
      .B_W(MUL_B),
      .STAGES(3)
  ) u_loop_mul (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(1'b0),
      .a(loop_mul_a),
      .b(loop_mul_b),
      // verilator lint_off PINCONNECTEMPTY
      .out_valid(),
      // verilator lint_on PINCONNECTEMPTY
      .p(loop_mul_p)
  );

  // normalized error: (E - L) / |A| with 16 fraction bits
  wire signed [MUL_P+IF:0] loop_err_wide = shift_round(
      {{(IF + 1) {loop_mul_p[MUL_P-1]}}, loop_mul_p}, 13
  );
  // The error is limited to plus or minus two, because the amplitude estimate starts from zero and
  // the first updates would otherwise kick the integrator far out of the pull-in range.
  localparam integer ERR_LIMIT = 2 << RBX_TCD_ERR_FRAC;
  localparam signed [EW-1:0] ERR_MAX = ERR_LIMIT[EW-1:0];
  wire loop_err_hi = (loop_err_wide > $signed({{(MUL_P + IF + 1 - EW) {1'b0}}, ERR_MAX}));
  wire loop_err_lo = (loop_err_wide < -$signed({{(MUL_P + IF + 1 - EW) {1'b0}}, ERR_MAX}));

  // loop terms
  // verilator lint_off UNUSEDSIGNAL
  // the terms fit 65 bits, see loop_term_q
  wire signed [MUL_P+IF:0] loop_k1_term = loop_term(loop_mul_p, loop_k1[21:16]);
  wire signed [MUL_P+IF:0] loop_k2_term = loop_term(loop_mul_p, loop_k2[21:16]);
  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_off UNUSEDSIGNAL
  // |cpll_freq * ratio| < 2^62, so the aid is below 2^30 words
  wire signed [MUL_P+IF:0] loop_aid_term = shift_round(
      {{(IF + 1) {loop_mul_p[MUL_P-1]}}, loop_mul_p}, RBX_TCD_AID_FRAC
  );

  // verilator lint_on UNUSEDSIGNAL

  // soft value: 8 (dump / amplitude), limited to plus or minus 31 and never zero
  // verilator lint_off UNUSEDSIGNAL
  // the quotient of a dump by its floored amplitude is below 2^24, so the top bits repeat the sign
  wire signed [MUL_P+IF:0] loop_soft_wide = shift_round(
      {{(IF + 1) {loop_mul_p[MUL_P-1]}}, loop_mul_p}, RBX_TCD_RECIP_NUM_W - 1 - 3
  );
  // verilator lint_on UNUSEDSIGNAL
  localparam integer SW = RBX_TCD_SOFT_W;
  localparam [SW-1:0] SOFT_MAX = RBX_TCD_SOFT_MAX[SW-1:0];
  wire loop_soft_hi = (loop_soft_wide > $signed({{(MUL_P + IF + 1 - SW) {1'b0}}, SOFT_MAX}));
  wire loop_soft_lo = (loop_soft_wide < -$signed({{(MUL_P + IF + 1 - SW) {1'b0}}, SOFT_MAX}));
  reg [SW-1:0] loop_soft_q;
  reg loop_soft_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_soft_q       <= {SW{1'b0}};
      loop_soft_valid_q <= 1'b0;
    end else begin
      loop_soft_valid_q <= loop_en && (loop_step_q == 4'd6);
      // A soft value that rounds to zero keeps the sign of the dump, so the hard decision is always the
      // sign of the dump itself.
      if (loop_step_q == 4'd6) begin
        if (loop_soft_hi) loop_soft_q <= SOFT_MAX;
        else if (loop_soft_lo) loop_soft_q <= -SOFT_MAX;
        else if (loop_soft_wide[SW-1:0] == {SW{1'b0}})
          loop_soft_q <= loop_scale_q[DW-1] ? {SW{1'b1}} : {{(SW - 1) {1'b0}}, 1'b1};
        else loop_soft_q <= loop_soft_wide[SW-1:0];
      end
    end
  end

  reg signed [IW-1:0] loop_prop_q;
  reg signed [IW-1:0] loop_int_q;
  reg signed [41:0] loop_aid_q;
  reg [39:0] loop_freq_q;
  reg loop_update_q;
  reg loop_sat_q;

  function automatic over_int(input signed [TW-1:0] value);
    begin
      over_int = (value > $signed({{(TW - IW) {1'b0}}, INT_MAX})) ||
          (value < $signed({{(TW - IW) {1'b1}}, INT_MIN}));
    end
  endfunction

  function automatic signed [IW-1:0] sat_int(input signed [TW-1:0] value);
    begin
      if (value > $signed({{(TW - IW) {1'b0}}, INT_MAX})) sat_int = INT_MAX;
      else if (value < $signed({{(TW - IW) {1'b1}}, INT_MIN})) sat_int = INT_MIN;
      else sat_int = value[IW-1:0];
    end
  endfunction

  // Shifted terms, the integrator sum and the output word each get a clock of their own, because the
  // variable shifts and the wide sums do not fit one clock together.
  // The terms are below 2^63 (a 16-bit mantissa times an error below 2^23, times at most 2^24), and the
  // output word is below 2^41.
  reg signed [IW:0] loop_term_q;
  reg signed [IW:0] loop_ctrl_sum_q;
  reg signed [41:0] loop_ctrl_q;
  wire signed [TW-1:0] loop_term_ext = {loop_term_q[IW], loop_term_q};
  wire signed [TW-1:0] loop_int_sum = {{2{loop_int_q[IW-1]}}, loop_int_q} + loop_term_ext;
  wire signed [IW:0] loop_ctrl_sum = {loop_int_q[IW-1], loop_int_q} + {loop_prop_q[IW-1], loop_prop_q};
  // verilator lint_off UNUSEDSIGNAL
  // (I + p) 2^-24 fits 41 bits
  wire signed [MUL_P+IF:0] loop_ctrl_word = shift_round(
      {{(MUL_P + IF - IW) {loop_ctrl_sum_q[IW]}}, loop_ctrl_sum_q}, IF
  );
  // verilator lint_on UNUSEDSIGNAL
  wire signed [MUL_P+IF:0] loop_freq_sum = {{(MUL_P + IF - 41) {loop_ctrl_q[41]}}, loop_ctrl_q} + {{(MUL_P + IF - 41) {loop_aid_q[41]}}, loop_aid_q} +
      {{(MUL_P + IF - 40) {1'b0}}, loop_nominal};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_err_q    <= {EW{1'b0}};
      loop_term_q   <= {(IW + 1) {1'b0}};
      loop_ctrl_sum_q <= {(IW + 1) {1'b0}};
      loop_ctrl_q   <= 42'd0;
      loop_prop_q   <= {IW{1'b0}};
      loop_int_q    <= {IW{1'b0}};
      loop_aid_q    <= 42'd0;
      loop_freq_q   <= 40'd0;
      loop_update_q <= 1'b0;
      loop_sat_q    <= 1'b0;
    end else if (!loop_en) begin
      loop_err_q    <= {EW{1'b0}};
      loop_term_q   <= {(IW + 1) {1'b0}};
      loop_ctrl_sum_q <= {(IW + 1) {1'b0}};
      loop_ctrl_q   <= 42'd0;
      loop_prop_q   <= {IW{1'b0}};
      loop_int_q    <= {IW{1'b0}};
      loop_aid_q    <= 42'd0;
      loop_freq_q   <= loop_nominal;
      loop_update_q <= 1'b0;
      loop_sat_q    <= 1'b0;
    end else begin
      loop_update_q <= 1'b0;
      loop_sat_q    <= 1'b0;
      case (loop_step_q)
        4'd4: begin
          if (loop_err_hi) loop_err_q <= ERR_MAX;
          else if (loop_err_lo) loop_err_q <= -ERR_MAX;
          else loop_err_q <= loop_err_wide[EW-1:0];
        end
        4'd5: begin
          loop_aid_q <= loop_aid_en ? loop_aid_term[41:0] : 42'd0;
        end
        4'd8: begin
          loop_term_q <= loop_k1_term[IW:0];
        end
        4'd9: begin
          loop_prop_q <= sat_int(loop_term_ext);
          loop_sat_q  <= over_int(loop_term_ext);
          loop_term_q <= loop_k2_term[IW:0];
        end
        4'd10: begin
          loop_int_q <= sat_int(loop_int_sum);
          loop_sat_q <= over_int(loop_int_sum);
        end
        4'd11: begin
          loop_ctrl_sum_q <= loop_ctrl_sum;
        end
        4'd12: begin
          loop_ctrl_q <= loop_ctrl_word[41:0];
        end
        4'd13: begin
          loop_update_q <= 1'b1;
          if (loop_freq_sum < 0) begin
            loop_freq_q <= 40'd0;
            loop_sat_q  <= 1'b1;
          end else if (loop_freq_sum > $signed({{(MUL_P + IF - 39) {1'b0}}, {40{1'b1}}})) begin
            loop_freq_q <= {40{1'b1}};
            loop_sat_q  <= 1'b1;
          end else begin
            loop_freq_q <= loop_freq_sum[39:0];
          end
        end
        default: ;
      endcase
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

  assign loop_freq       = loop_fresh_q ? loop_nominal : loop_freq_q;
  assign loop_update     = loop_update_q;
  assign loop_amplitude  = loop_amp_int;
  assign loop_error      = loop_err_q;
  assign loop_recip      = loop_recip_q;
  assign loop_integ      = loop_int_q;
  assign loop_sat        = loop_sat_q;
  assign loop_soft       = loop_soft_q;
  assign loop_soft_valid = loop_soft_valid_q;

endmodule
