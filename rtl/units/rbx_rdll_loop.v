// Ranging DLL discriminator, prompt amplitude and second-order loop filter
//
// At each dump early minus late is multiplied by the reciprocal of the low-passed prompt, sign
// included, so a DLL settled on the inverted range clock still pulls the right way. The integrator
// and the proportional term are frequency words with 24 fraction bits, so coefficient commits are
// bumpless. The carrier aid (cpll_freq times a register ratio) is added to the nominal word, and all
// products share one multiplier on consecutive clocks after the dump.
module rbx_rdll_loop (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        loop_en,
    input  wire        dump_valid,
    input  wire        loop_amp_abs,
    input  wire [19:0] dump_early,
    input  wire [19:0] dump_prompt,
    input  wire [19:0] dump_late,
    input  wire [39:0] loop_nominal,
    input  wire [21:0] loop_k1,
    input  wire [21:0] loop_k2,
    input  wire        loop_aid_en,
    input  wire [23:0] loop_aid_ratio,
    input  wire [39:0] cpll_freq,
    input  wire [ 3:0] loop_amp_shift,
    input  wire [19:0] loop_amp_floor,
    output wire [39:0] loop_freq,
    output wire        loop_update,
    output wire [19:0] loop_amplitude,
    output wire [23:0] loop_error,
    output wire [23:0] loop_recip,
    output wire [63:0] loop_integ,
    output wire        loop_sat
);

  // verilator lint_off UNUSEDPARAM
  // the include file defines more names than this module uses
  `include "rbx_rdll_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer DW = RBX_RDLL_DUMP_W;
  localparam integer AF = RBX_RDLL_AMP_FRAC;
  localparam integer A_W = DW + AF;
  localparam integer EW = RBX_RDLL_ERR_W;
  localparam integer RW = RBX_RDLL_RECIP_W;
  localparam integer IW = RBX_RDLL_INT_W;
  localparam integer IF = RBX_RDLL_INT_FRAC;
  localparam integer MUL_A = 24;
  localparam integer MUL_B = DW + 1;
  localparam integer MUL_P = MUL_A + MUL_B;
  localparam [IW-1:0] INT_MAX = {1'b0, {(IW - 1) {1'b1}}};
  localparam [IW-1:0] INT_MIN = {1'b1, {(IW - 1) {1'b0}}};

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

  // Prompt amplitude filter, 8 fraction bits below the dump LSB. The difference, the rounded shift
  // and the sum take a clock each, three clocks after the dump and well before the next one.
  reg signed [A_W-1:0] loop_amp_q;
  reg signed [A_W:0] loop_amp_diff_s1;
  reg signed [A_W:0] loop_amp_step_s2;
  reg loop_amp_s1;
  reg loop_amp_s2;
  reg loop_amp_neg_q;
  wire signed [A_W:0] loop_amp_diff = {dump_prompt[DW-1], dump_prompt, {AF{1'b0}}} - {loop_amp_q[A_W-1], loop_amp_q};
  // verilator lint_off UNUSEDSIGNAL
  // the filter output lies between its old value and the prompt, so the top bits repeat the sign
  wire signed [A_W+1:0] loop_amp_next = {{2{loop_amp_q[A_W-1]}}, loop_amp_q} + {loop_amp_step_s2[A_W], loop_amp_step_s2};
  // verilator lint_on UNUSEDSIGNAL

  reg signed [DW:0] loop_el_q;
  wire signed [DW-1:0] loop_amp_int = loop_amp_q[A_W-1:AF];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_amp_q       <= {A_W{1'b0}};
      loop_amp_diff_s1 <= {(A_W + 1) {1'b0}};
      loop_amp_step_s2 <= {(A_W + 1) {1'b0}};
      loop_amp_s1      <= 1'b0;
      loop_amp_s2      <= 1'b0;
      loop_amp_neg_q   <= 1'b0;
      loop_el_q        <= {(DW + 1) {1'b0}};
    end else if (!loop_en) begin
      loop_amp_q     <= {A_W{1'b0}};
      loop_amp_s1    <= 1'b0;
      loop_amp_s2    <= 1'b0;
      loop_amp_neg_q <= 1'b0;
      loop_el_q      <= {(DW + 1) {1'b0}};
    end else begin
      loop_amp_s1 <= dump_valid;
      loop_amp_s2 <= loop_amp_s1;
      if (dump_valid) begin
        loop_amp_diff_s1 <= loop_amp_diff;
        loop_el_q <= {dump_early[DW-1], dump_early} - {dump_late[DW-1], dump_late};
      end
      if (loop_amp_s1) loop_amp_step_s2 <= amp_round(loop_amp_diff_s1, loop_amp_shift);

      // The loaded composite correlates positively, so the estimate is not left to swing through
      // zero. The sign flip waits until no update is in flight.
      if (loop_amp_abs) loop_amp_neg_q <= 1'b1;
      if (loop_amp_s2) begin
        loop_amp_q <= loop_amp_next[A_W-1:0];
      end else if (loop_amp_neg_q && !dump_valid && !loop_amp_s1) begin
        loop_amp_neg_q <= 1'b0;
        if (loop_amp_q[A_W-1]) loop_amp_q <= -loop_amp_q;
      end
    end
  end

  // reciprocal of the amplitude magnitude, rerun continuously
  wire [DW-1:0] loop_amp_mag = loop_amp_int[DW-1] ? -loop_amp_int : loop_amp_int;
  wire [DW-1:0] loop_floor = (loop_amp_floor < RBX_RDLL_AMP_FLOOR_MIN[DW-1:0]) ? RBX_RDLL_AMP_FLOOR_MIN[DW-1:0] : loop_amp_floor;
  wire [DW-1:0] loop_den = (loop_amp_mag < loop_floor) ? loop_floor : loop_amp_mag;
  wire loop_div_busy;
  wire loop_div_done;
  wire [RBX_RDLL_RECIP_NUM_W-1:0] loop_div_quo;
  reg loop_div_start;
  reg [RW-1:0] loop_recip_q;

  rbx_divu #(
      .NUM_W(RBX_RDLL_RECIP_NUM_W),
      .DEN_W(DW),
      .BITS_PER_CLK(1)
  ) u_recip (
      .clk  (clk),
      .rst_n(rst_n),
      .start(loop_div_start),
      .num  ({1'b1, {(RBX_RDLL_RECIP_NUM_W - 1) {1'b0}}}),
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
        if (|loop_div_quo[RBX_RDLL_RECIP_NUM_W-1:RW-1]) loop_recip_q <= {1'b0, {(RW - 1) {1'b1}}};
        else loop_recip_q <= loop_div_quo[RW-1:0];
      end
    end
  end

  // Product schedule after each dump. An operand pair taken at step n gives its product at step
  // n + 3. The aid takes two products, one for each 20-bit half of cpll_freq. The sums that are too
  // wide for one clock are split into halves on two steps, with the carry held between them, because
  // synthesis folds a carry select back into one long carry chain.
  reg [3:0] loop_step_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_step_q <= 4'd0;
    end else if (!loop_en) begin
      loop_step_q <= 4'd0;
    end else if (dump_valid) begin
      loop_step_q <= 4'd1;
    end else if (loop_step_q != 4'd0) begin
      loop_step_q <= (loop_step_q == 4'd14) ? 4'd0 : loop_step_q + 4'd1;
    end
  end

  // shared multiplier
  reg signed [MUL_A-1:0] loop_mul_a;
  reg signed [MUL_B-1:0] loop_mul_b;
  wire signed [MUL_P-1:0] loop_mul_p;
  reg signed [EW-1:0] loop_err_q;
  reg [19:0] loop_cpll_hi_q;
  // verilator lint_off UNUSEDSIGNAL
  // the reciprocal is below 2^23, so its negation fits the 24-bit operand
  wire signed [RW:0] loop_recip_signed = loop_amp_q[A_W-1] ? -$signed(
      {1'b0, loop_recip_q}
  ) : $signed(
      {1'b0, loop_recip_q}
  );
  // verilator lint_on UNUSEDSIGNAL

  // The high half of cpll_freq is held from step 2, so that both halves come from one word.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_cpll_hi_q <= 20'd0;
    end else if (loop_step_q == 4'd2) begin
      loop_cpll_hi_q <= cpll_freq[39:20];
    end
  end

  always @(*) begin
    loop_mul_a = {MUL_A{1'b0}};
    loop_mul_b = {MUL_B{1'b0}};
    case (loop_step_q)
      4'd1: begin
        loop_mul_a = loop_recip_signed[MUL_A-1:0];
        loop_mul_b = loop_el_q;
      end
      4'd2: begin
        loop_mul_a = loop_aid_ratio;
        loop_mul_b = {1'b0, cpll_freq[19:0]};
      end
      4'd3: begin
        loop_mul_a = loop_aid_ratio;
        loop_mul_b = {loop_cpll_hi_q[19], loop_cpll_hi_q};
      end
      4'd5: begin
        loop_mul_a = loop_err_q;
        loop_mul_b = {{(MUL_B - 16) {1'b0}}, loop_k1[15:0]};
      end
      4'd6: begin
        loop_mul_a = loop_err_q;
        loop_mul_b = {{(MUL_B - 16) {1'b0}}, loop_k2[15:0]};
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

  // verilator lint_off UNUSEDSIGNAL
  // every product fits 44 bits
  wire [MUL_P-1:0] loop_mul_bits = loop_mul_p;
  // verilator lint_on UNUSEDSIGNAL

  // normalized error: (E - L) / |A| with 16 fraction bits
  localparam integer ERR_Q_W = MUL_P - 13;
  wire signed [ERR_Q_W-1:0] loop_err_quo = loop_mul_p[MUL_P-1:13];
  wire loop_err_up = loop_mul_p[12] & ((|loop_mul_p[11:0]) | loop_mul_p[13]);
  wire signed [ERR_Q_W:0] loop_err_wide = {loop_err_quo[ERR_Q_W-1], loop_err_quo} +
      {{ERR_Q_W{1'b0}}, loop_err_up};
  wire signed [ERR_Q_W:0] loop_err_max = {{(ERR_Q_W - EW + 2) {1'b0}}, {(EW - 1) {1'b1}}};
  wire loop_err_hi = (loop_err_wide > loop_err_max);
  wire loop_err_lo = (loop_err_wide < -loop_err_max);

  // Aid sum S = H + (L >> 20) from the products L and H of the low and high halves. The aid word is
  // S 2^-12, and the low 20 bits of L only count in its rounding.
  reg signed [23:0] loop_aid_part_q;
  reg loop_aid_sticky_q;
  reg [43:0] loop_aid_sum_q;
  reg loop_aid_carry_q;
  wire [22:0] loop_aid_sum_lo = {1'b0, loop_mul_bits[21:0]} + {1'b0, loop_aid_part_q[21:0]};
  wire [21:0] loop_aid_sum_hi = loop_aid_sum_q[43:22] +
      {{20{loop_aid_part_q[23]}}, loop_aid_part_q[23:22]} + {21'd0, loop_aid_carry_q};
  wire [31:0] loop_aid_quo = loop_aid_en ? loop_aid_sum_q[43:12] : 32'd0;
  wire loop_aid_up = loop_aid_en & loop_aid_sum_q[11] &
      ((|loop_aid_sum_q[10:0]) | loop_aid_sticky_q | loop_aid_sum_q[12]);

  // nominal word plus aid
  reg [41:0] loop_base_q;
  reg loop_base_carry_q;
  wire [22:0] loop_base_lo = {1'b0, loop_nominal[21:0]} + {1'b0, loop_aid_quo[21:0]} +
      {22'd0, loop_aid_up};
  wire [19:0] loop_base_hi = {2'b00, loop_nominal[39:22]} +
      {{10{loop_aid_quo[31]}}, loop_aid_quo[31:22]} + {19'd0, loop_base_carry_q};

  // Loop term K e = mantissa e 2^(24 - shift). The product is below 2^39 in magnitude, so it is
  // placed 24 bits up and shifted right by the shift code, rounding half to even. The rounding
  // increment is kept aside as the carry into the sum that takes the term.
  reg [5:0] loop_shift_q;
  wire signed [IW:0] loop_term_wide = {loop_mul_bits[40:0], {IF{1'b0}}};
  wire signed [IW:0] loop_term_quo = loop_term_wide >>> loop_shift_q;
  wire [IW:0] loop_term_cut = ~({(IW + 1) {1'b1}} << loop_shift_q);
  wire loop_term_guard = |(loop_term_wide & loop_term_cut & ~(loop_term_cut >> 1));
  wire loop_term_sticky = |(loop_term_wide & (loop_term_cut >> 1));
  wire loop_term_up = loop_term_guard & (loop_term_sticky | loop_term_quo[0]);

  reg signed [IW:0] loop_term_q;
  reg loop_term_up_q;
  reg signed [IW-1:0] loop_prop_q;
  reg loop_prop_up_q;
  reg signed [IW-1:0] loop_int_q;
  wire loop_term_over = (loop_term_q[IW] != loop_term_q[IW-1]);

  // I + K2 e in two halves at steps 10 and 11, saturated at step 12
  localparam integer TW = IW + 2;
  reg [TW-1:0] loop_int_sum_q;
  reg loop_int_carry_q;
  wire [32:0] loop_int_lo = {1'b0, loop_int_q[31:0]} + {1'b0, loop_term_q[31:0]} +
      {32'd0, loop_term_up_q};
  wire [TW-33:0] loop_int_hi = {{2{loop_int_q[IW-1]}}, loop_int_q[IW-1:32]} +
      {loop_term_q[IW], loop_term_q[IW:32]} + {{(TW - 33) {1'b0}}, loop_int_carry_q};
  wire loop_int_over = (loop_int_sum_q[TW-1:IW-1] != 3'b000) &&
      (loop_int_sum_q[TW-1:IW-1] != 3'b111);
  wire [IW-1:0] loop_int_next = loop_int_over ? (loop_int_sum_q[TW-1] ? INT_MIN : INT_MAX) :
      loop_int_sum_q[IW-1:0];

  // F = nominal + aid + (I + p) 2^-24, rounded half to even and clamped to 0 and 2^40 - 1. The
  // bits of I + p below 2^24 are summed at step 12, from the saturated I, and give the carry into
  // bit 24 and the rounding. Steps 13 and 14 add the three upper parts as one carry-save sum.
  wire [24:0] loop_ctrl_lo = {1'b0, loop_int_next[23:0]} + {1'b0, loop_prop_q[23:0]} +
      {24'd0, loop_prop_up_q};
  wire loop_ctrl_bit24 = loop_int_next[24] ^ loop_prop_q[24] ^ loop_ctrl_lo[24];
  wire loop_ctrl_up = loop_ctrl_lo[23] & ((|loop_ctrl_lo[22:0]) | loop_ctrl_bit24);
  reg loop_ctrl_carry_q;
  reg loop_ctrl_up_q;
  wire [42:0] loop_csa_a = {loop_base_q[41], loop_base_q};
  wire [42:0] loop_csa_b = {{3{loop_int_q[IW-1]}}, loop_int_q[IW-1:IF]};
  wire [42:0] loop_csa_c = {{3{loop_prop_q[IW-1]}}, loop_prop_q[IW-1:IF]};
  wire [42:0] loop_csa_s = loop_csa_a ^ loop_csa_b ^ loop_csa_c;
  wire [42:0] loop_csa_k = {
    (loop_csa_a[41:0] & loop_csa_b[41:0]) | (loop_csa_a[41:0] & loop_csa_c[41:0]) |
        (loop_csa_b[41:0] & loop_csa_c[41:0]),
    loop_ctrl_carry_q
  };
  reg [21:0] loop_freq_lo_q;
  reg loop_freq_carry_q;
  wire [22:0] loop_freq_lo = {1'b0, loop_csa_s[21:0]} + {1'b0, loop_csa_k[21:0]} +
      {22'd0, loop_ctrl_up_q};
  wire [20:0] loop_freq_hi = loop_csa_s[42:22] + loop_csa_k[42:22] + {20'd0, loop_freq_carry_q};

  reg [39:0] loop_freq_q;
  reg loop_update_q;
  reg loop_sat_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_err_q        <= {EW{1'b0}};
      loop_aid_part_q   <= 24'd0;
      loop_aid_sticky_q <= 1'b0;
      loop_aid_sum_q    <= 44'd0;
      loop_aid_carry_q  <= 1'b0;
      loop_base_q       <= 42'd0;
      loop_base_carry_q <= 1'b0;
      loop_shift_q      <= 6'd0;
      loop_term_q       <= {(IW + 1) {1'b0}};
      loop_term_up_q    <= 1'b0;
      loop_prop_q       <= {IW{1'b0}};
      loop_prop_up_q    <= 1'b0;
      loop_int_q        <= {IW{1'b0}};
      loop_int_sum_q    <= {TW{1'b0}};
      loop_int_carry_q  <= 1'b0;
      loop_ctrl_carry_q <= 1'b0;
      loop_ctrl_up_q    <= 1'b0;
      loop_freq_lo_q    <= 22'd0;
      loop_freq_carry_q <= 1'b0;
      loop_freq_q       <= 40'd0;
      loop_update_q     <= 1'b0;
      loop_sat_q        <= 1'b0;
    end else if (!loop_en) begin
      loop_err_q     <= {EW{1'b0}};
      loop_aid_sum_q <= 44'd0;
      loop_base_q    <= 42'd0;
      loop_term_q    <= {(IW + 1) {1'b0}};
      loop_term_up_q <= 1'b0;
      loop_prop_q    <= {IW{1'b0}};
      loop_prop_up_q <= 1'b0;
      loop_int_q     <= {IW{1'b0}};
      loop_freq_q    <= loop_nominal;
      loop_update_q  <= 1'b0;
      loop_sat_q     <= 1'b0;
    end else begin
      loop_update_q <= 1'b0;
      loop_sat_q    <= 1'b0;

      loop_shift_q <= (loop_step_q == 4'd7) ? loop_k1[21:16] : loop_k2[21:16];
      case (loop_step_q)
        4'd4: begin
          if (loop_err_hi) loop_err_q <= {1'b0, {(EW - 1) {1'b1}}};
          else if (loop_err_lo) loop_err_q <= {1'b1, {(EW - 2) {1'b0}}, 1'b1};
          else loop_err_q <= loop_err_wide[EW-1:0];
        end
        4'd5: begin
          loop_aid_part_q   <= loop_mul_bits[43:20];
          loop_aid_sticky_q <= |loop_mul_bits[19:0];
        end
        4'd6: begin
          loop_aid_sum_q   <= {loop_mul_bits[43:22], loop_aid_sum_lo[21:0]};
          loop_aid_carry_q <= loop_aid_sum_lo[22];
        end
        4'd7: begin
          loop_aid_sum_q[43:22] <= loop_aid_sum_hi;
        end
        4'd8: begin
          loop_base_q[21:0] <= loop_base_lo[21:0];
          loop_base_carry_q <= loop_base_lo[22];
          loop_term_q       <= loop_term_quo;
          loop_term_up_q    <= loop_term_up;
        end
        4'd9: begin
          loop_base_q[41:22] <= loop_base_hi;
          loop_prop_q <= loop_term_over ? (loop_term_q[IW] ? INT_MIN : INT_MAX) : loop_term_q[IW-1:0];
          loop_prop_up_q <= loop_term_up_q;
          loop_sat_q <= loop_term_over;
          loop_term_q <= loop_term_quo;
          loop_term_up_q <= loop_term_up;
        end
        4'd10: begin
          loop_int_sum_q[31:0] <= loop_int_lo[31:0];
          loop_int_carry_q     <= loop_int_lo[32];
        end
        4'd11: begin
          loop_int_sum_q[TW-1:32] <= loop_int_hi;
        end
        4'd12: begin
          loop_int_q        <= loop_int_next;
          loop_sat_q        <= loop_int_over;
          loop_ctrl_carry_q <= loop_ctrl_lo[24];
          loop_ctrl_up_q    <= loop_ctrl_up;
        end
        4'd13: begin
          loop_freq_lo_q    <= loop_freq_lo[21:0];
          loop_freq_carry_q <= loop_freq_lo[22];
        end
        4'd14: begin
          loop_update_q <= 1'b1;
          if (loop_freq_hi[20]) begin
            loop_freq_q <= 40'd0;
            loop_sat_q  <= 1'b1;
          end else if (|loop_freq_hi[19:18]) begin
            loop_freq_q <= {40{1'b1}};
            loop_sat_q  <= 1'b1;
          end else begin
            loop_freq_q <= {loop_freq_hi[17:0], loop_freq_lo_q};
          end
        end
        default: ;
      endcase
    end
  end

  assign loop_freq      = loop_freq_q;
  assign loop_update    = loop_update_q;
  assign loop_amplitude = loop_amp_int;
  assign loop_error     = loop_err_q;
  assign loop_recip     = loop_recip_q;
  assign loop_integ     = loop_int_q;
  assign loop_sat       = loop_sat_q;

endmodule
