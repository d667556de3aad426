// Third-order carrier loop filter
//
// After each dump one shared multiplier forms the phase error e = Q R 2^(n-31) and then K1 e, K2 e
// and K3 e. The word f + K1 e is taken before f and r move. The frequency integrator f (words, 32
// fraction bits) and the rate integrator r (words per dump) hold physical quantities, so a
// coefficient change is bumpless, and r is rescaled by a shift when the dump length changes. The
// sums of the word, f, r and the rate average are split into a low half and a high half on
// consecutive clocks. Presets and false-lock steps write f directly and also leave as a new NCO word.
module rbx_cpll_filt (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        loop_run,
    input  wire        dump_valid,
    input  wire [23:0] dump_q,
    input  wire [ 3:0] dump_log2,
    input  wire [ 3:0] next_log2,
    input  wire [24:0] recip,
    input  wire [ 4:0] recip_norm,
    input  wire        recip_valid,
    input  wire [21:0] coef_k1,
    input  wire [21:0] coef_k2,
    input  wire [21:0] coef_k3,
    input  wire        preset_req,
    input  wire [39:0] preset_word,
    input  wire        step_req,
    input  wire [39:0] step_word,
    output wire        nco_req,
    output wire [39:0] nco_req_word,
    output wire [23:0] filt_err,
    output wire [39:0] filt_freq,
    output wire [39:0] filt_rate,
    output wire        evt_sat
);

  // verilator lint_off UNUSEDPARAM
  // shared include, this module uses only some of its fields
  `include "rbx_cpll_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer WORD_W = 40;
  localparam integer FRAC_W = RBX_CPLL_FRAC_W;
  localparam integer F_W = WORD_W + FRAC_W;
  localparam integer R_W = RBX_CPLL_RATE_INT_W + FRAC_W;
  localparam integer T_W = 80;
  localparam integer ERR_W = RBX_CPLL_ERR_W;
  localparam integer MUL_A_W = 25;
  localparam integer MUL_B_W = 26;
  localparam integer P_W = MUL_A_W + MUL_B_W;
  localparam integer MUL_STAGES = 3;
  localparam integer SH_W = T_W + 4;

  localparam integer WORD_HI_W = T_W - FRAC_W;
  localparam integer F_SUM_W = F_W + 4;
  localparam integer F_LO_W = F_SUM_W / 2;
  localparam integer R_SUM_W = F_W + 1;
  localparam integer R_LO_W = R_SUM_W / 2;

  // ST_RATE keeps its number, the testbench watches it
  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_WAIT_ERR = 4'd1;
  localparam [3:0] ST_K1 = 4'd2;
  localparam [3:0] ST_K2 = 4'd3;
  localparam [3:0] ST_K3 = 4'd4;
  localparam [3:0] ST_WAIT_PROD = 4'd5;
  localparam [3:0] ST_WORD = 4'd6;
  localparam [3:0] ST_RATE = 4'd7;
  localparam [3:0] ST_SCALE_R = 4'd8;
  localparam [3:0] ST_ROUND_R = 4'd9;
  localparam [3:0] ST_SCALE_A = 4'd10;
  localparam [3:0] ST_ROUND_A = 4'd11;
  localparam [3:0] ST_AVG_DIFF = 4'd12;
  localparam [3:0] ST_AVG_STEP = 4'd13;
  localparam [3:0] ST_AVG_HI = 4'd14;
  localparam [3:0] ST_RATE_LO = 4'd15;
  localparam integer AVG_LO_W = R_W / 2;
  localparam [4:0] RATE_AVG_LOG2 = 5'd16;
  localparam integer AVG_AGE_W = 20;
  localparam [AVG_AGE_W-1:0] AVG_FULL = 20'h80000;

  localparam signed [T_W-1:0] F_MAX = {{(T_W - F_W + 1) {1'b0}}, {(F_W - 1) {1'b1}}};
  localparam signed [T_W-1:0] F_MIN = {{(T_W - F_W + 1) {1'b1}}, {(F_W - 1) {1'b0}}};
  localparam signed [T_W-1:0] R_MAX = {{(T_W - R_W + 1) {1'b0}}, {(R_W - 1) {1'b1}}};
  localparam signed [T_W-1:0] R_MIN = {{(T_W - R_W + 1) {1'b1}}, {(R_W - 1) {1'b0}}};
  localparam signed [T_W-1:0] W_MAX = {{(T_W - WORD_W + 1) {1'b0}}, {(WORD_W - 1) {1'b1}}};
  localparam signed [T_W-1:0] W_MIN = {{(T_W - WORD_W + 1) {1'b1}}, {(WORD_W - 1) {1'b0}}};
  localparam signed [P_W-1:0] E_MAX = {{(P_W - ERR_W + 1) {1'b0}}, {(ERR_W - 1) {1'b1}}};
  localparam signed [P_W-1:0] E_MIN = {{(P_W - ERR_W + 1) {1'b1}}, {(ERR_W - 1) {1'b0}}};

  // the same rounding, four bits wider for the product shifter
  function signed [SH_W-1:0] round_shift_product;
    input signed [SH_W-1:0] value;
    input [6:0] shift;
    reg signed [SH_W-1:0] half;
    begin
      if (shift == 7'd0) begin
        round_shift_product = value;
      end else begin
        half = ({{(SH_W - 1) {1'b0}}, 1'b1} << (shift - 1)) - 1;
        round_shift_product =
            (value + half + $signed({{(SH_W - 1) {1'b0}}, value[{1'b0, shift[5:0]}]})) >>> shift;
      end
    end
  endfunction

  // Carry of a right shift rounded half to even, so that the rounded value is the shifted value
  // plus this bit. The shifted value and the bit are registered before the sum.
  function round_carry;
    input signed [T_W-1:0] value;
    input [4:0] shift;
    reg [T_W-1:0] below;
    begin
      if (shift == 5'd0) begin
        round_carry = 1'b0;
      end else begin
        below = value & (({{(T_W - 1) {1'b0}}, 1'b1} << (shift - 1)) - 1);
        round_carry = value[{2'b00, shift}-7'd1] & ((|below) | value[{2'b00, shift}]);
      end
    end
  endfunction

  // a value fits W bits when its bits from W - 1 up are all equal
  function fits;
    input [T_W-1:0] value;
    input integer width;
    reg [T_W-1:0] top;
    begin
      top  = value >> (width - 1);
      fits = (top == {T_W{1'b0}}) || (top == ({T_W{1'b1}} >> (width - 1)));
    end
  endfunction

  function signed [T_W-1:0] clamp;
    input signed [T_W-1:0] value;
    input signed [T_W-1:0] upper;
    input signed [T_W-1:0] lower;
    begin
      if (value > upper) begin
        clamp = upper;
      end else if (value < lower) begin
        clamp = lower;
      end else begin
        clamp = value;
      end
    end
  endfunction

  reg [3:0] filt_state_q;
  reg [1:0] filt_out_index_q;
  reg signed [F_W-1:0] filt_f_q;
  reg signed [R_W-1:0] filt_r_q;
  reg signed [ERR_W-1:0] filt_err_q;
  reg [4:0] filt_norm_q;
  reg [3:0] filt_dump_log2_q;
  reg filt_step_pending_q;
  reg signed [WORD_W-1:0] filt_step_q;
  reg filt_req_q;
  reg [WORD_W-1:0] filt_word_q;
  reg filt_sat_q;
  reg [MUL_STAGES-1:0] filt_inflight_q;
  reg signed [R_W-1:0] filt_r_avg_q;
  reg [AVG_AGE_W-1:0] filt_avg_age_q;
  reg [65:0] filt_coef_q;
  reg filt_coef_change_q;
  reg signed [T_W-1:0] filt_term_q;
  reg [1:0] filt_term_index_q;
  reg filt_term_valid_q;
  reg [6:0] filt_prod_shift_q;
  reg filt_loop_word_q;

  // The next dump length changes only on a dump boundary, many clocks before the rescale, so a
  // registered copy takes the configuration decode off the rescale paths.
  reg [3:0] filt_next_log2_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filt_next_log2_q <= 4'd3;
    end else begin
      filt_next_log2_q <= next_log2;
    end
  end

  // shared multiplier
  reg filt_mul_valid;
  reg signed [MUL_A_W-1:0] filt_mul_a;
  reg signed [MUL_B_W-1:0] filt_mul_b;
  wire filt_prod_valid;
  wire signed [P_W-1:0] filt_prod;

  always @(*) begin
    filt_mul_valid = 1'b0;
    filt_mul_a = {MUL_A_W{1'b0}};
    filt_mul_b = {MUL_B_W{1'b0}};
    case (filt_state_q)
      ST_IDLE: begin
        // Products left over from an aborted update must drain first, and a dump that comes
        // before the reciprocal of a new amplitude floor is skipped.
        filt_mul_valid = dump_valid & loop_run & ~preset_req & ~(|filt_inflight_q) & recip_valid;
        filt_mul_a = {dump_q[ERR_W-1], dump_q};
        filt_mul_b = {1'b0, recip};
      end
      ST_K1: begin
        filt_mul_valid = 1'b1;
        filt_mul_a = {filt_err_q[ERR_W-1], filt_err_q};
        filt_mul_b = {10'd0, coef_k1[15:0]};
      end
      ST_K2: begin
        filt_mul_valid = 1'b1;
        filt_mul_a = {filt_err_q[ERR_W-1], filt_err_q};
        filt_mul_b = {10'd0, coef_k2[15:0]};
      end
      ST_K3: begin
        filt_mul_valid = 1'b1;
        filt_mul_a = {filt_err_q[ERR_W-1], filt_err_q};
        filt_mul_b = {10'd0, coef_k3[15:0]};
      end
      default: begin
        filt_mul_valid = 1'b0;
      end
    endcase
  end

  rbx_mul #(
      .A_W   (MUL_A_W),
      .B_W   (MUL_B_W),
      .STAGES(MUL_STAGES)
  ) u_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (filt_mul_valid),
      .a        (filt_mul_a),
      .b        (filt_mul_b),
      .out_valid(filt_prod_valid),
      .p        (filt_prod)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filt_inflight_q <= {MUL_STAGES{1'b0}};
    end else begin
      filt_inflight_q <= {filt_inflight_q[MUL_STAGES-2:0], filt_mul_valid};
    end
  end

  // One shifter for every product. Each product is taken up by 2^32 and then shifted right with
  // rounding, by 63 - n for the phase error Q R 2^(n-31) and by s for a term m e 2^(32-s) in units
  // of 2^-32 word. The four extra bits keep Q R 2^32 and its rounding offset in range. The shift
  // is registered ahead of each product, which arrives at least one clock after its index moves.
  wire [1:0] filt_next_index = filt_out_index_q + {1'b0, filt_prod_valid};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filt_prod_shift_q <= 7'd0;
    end else if (filt_state_q == ST_WAIT_ERR && !filt_prod_valid) begin
      filt_prod_shift_q <= 7'd63 - {2'b00, filt_norm_q};
    end else begin
      filt_prod_shift_q <= {
        1'b0,
        (filt_next_index == 2'd1) ? coef_k1[21:16] :
          (filt_next_index == 2'd2) ? coef_k2[21:16] : coef_k3[21:16]
      };
    end
  end

  wire signed [SH_W-1:0] filt_prod_up = {{(SH_W - P_W) {filt_prod[P_W-1]}}, filt_prod} <<< FRAC_W;
  // verilator lint_off UNUSEDSIGNAL
  // error and terms fit T_W bits after the shift
  wire signed [SH_W-1:0] filt_prod_shifted = round_shift_product(filt_prod_up, filt_prod_shift_q);
  // verilator lint_on UNUSEDSIGNAL

  // phase error from Q R, saturated by its top bits
  wire signed [T_W-1:0] filt_err_wide = filt_prod_shifted[T_W-1:0];
  wire filt_err_fits = fits(filt_err_wide, ERR_W);
  wire filt_err_hi = ~filt_err_fits & ~filt_err_wide[T_W-1];
  wire filt_err_lo = ~filt_err_fits & filt_err_wide[T_W-1];
  wire [ERR_W-1:0] filt_err_sat = filt_err_hi ? E_MAX[ERR_W-1:0] : filt_err_lo ? E_MIN[ERR_W-1:0] :
      filt_err_wide[ERR_W-1:0];
  wire signed [T_W-1:0] filt_term = filt_prod_shifted[T_W-1:0];

  // NCO word: f + K1 e, low half with K1 e, high half in the next clock, rounding at ST_WORD
  reg [FRAC_W-1:0] filt_word_lo_q;
  reg filt_word_carry_q;
  reg signed [WORD_HI_W-1:0] filt_word_term_q;
  reg signed [WORD_HI_W-1:0] filt_word_hi_q;
  wire [FRAC_W:0] filt_word_lo_sum = {1'b0, filt_f_q[FRAC_W-1:0]} + {1'b0, filt_term_q[FRAC_W-1:0]};
  wire signed [WORD_HI_W-1:0] filt_word_hi_sum =
      {{(WORD_HI_W - WORD_W) {filt_f_q[F_W-1]}}, filt_f_q[F_W-1:FRAC_W]} + filt_word_term_q +
      {{(WORD_HI_W - 1) {1'b0}}, filt_word_carry_q};
  wire filt_word_up = filt_word_lo_q[FRAC_W-1] & ((|filt_word_lo_q[FRAC_W-2:0]) | filt_word_hi_q[0]);
  wire signed [WORD_HI_W-1:0] filt_word_round = filt_word_hi_q +
      {{(WORD_HI_W - 1) {1'b0}}, filt_word_up};
  wire filt_word_fits = fits(
      {{(T_W - WORD_HI_W) {filt_word_round[WORD_HI_W-1]}}, filt_word_round}, WORD_W
  );
  wire [WORD_W-1:0] filt_word_new = filt_word_fits ? filt_word_round[WORD_W-1:0] :
      filt_word_round[WORD_HI_W-1] ? W_MIN[WORD_W-1:0] : W_MAX[WORD_W-1:0];

  // f + K2 e + r: carry-save first, then the low half and the high half with the clamp
  wire signed [F_SUM_W-1:0] filt_fa = {{(F_SUM_W - F_W) {filt_f_q[F_W-1]}}, filt_f_q};
  wire signed [F_SUM_W-1:0] filt_fb = filt_term_q[F_SUM_W-1:0];
  wire signed [F_SUM_W-1:0] filt_fc = {{(F_SUM_W - R_W) {filt_r_q[R_W-1]}}, filt_r_q};
  wire [F_SUM_W-1:0] filt_fs = filt_fa ^ filt_fb ^ filt_fc;
  wire [F_SUM_W-1:0] filt_fcy = {
    (filt_fa[F_SUM_W-2:0] & filt_fb[F_SUM_W-2:0]) |
      (filt_fa[F_SUM_W-2:0] & filt_fc[F_SUM_W-2:0]) | (filt_fb[F_SUM_W-2:0] & filt_fc[F_SUM_W-2:0]),
    1'b0
  };
  reg [F_LO_W-1:0] filt_f_lo_q;
  reg filt_f_carry_q;
  reg [F_SUM_W-F_LO_W-1:0] filt_fs_hi_q;
  reg [F_SUM_W-F_LO_W-1:0] filt_fcy_hi_q;
  wire [F_LO_W:0] filt_f_lo_sum = {1'b0, filt_fs[F_LO_W-1:0]} + {1'b0, filt_fcy[F_LO_W-1:0]};
  wire [F_SUM_W-F_LO_W-1:0] filt_f_hi_sum = filt_fs_hi_q + filt_fcy_hi_q +
      {{(F_SUM_W - F_LO_W - 1) {1'b0}}, filt_f_carry_q};
  wire [F_SUM_W-1:0] filt_f_sum = {filt_f_hi_sum, filt_f_lo_q};
  wire filt_f_fits = fits({{(T_W - F_SUM_W) {filt_f_sum[F_SUM_W-1]}}, filt_f_sum}, F_W);
  wire [F_W-1:0] filt_f_new = filt_f_fits ? filt_f_sum[F_W-1:0] :
      filt_f_sum[F_SUM_W-1] ? F_MIN[F_W-1:0] : F_MAX[F_W-1:0];

  // r + K3 e, the same way. K3 e stays below 2^71 in units of 2^-32 word.
  wire signed [R_SUM_W-1:0] filt_ra = {{(R_SUM_W - R_W) {filt_r_q[R_W-1]}}, filt_r_q};
  wire signed [R_SUM_W-1:0] filt_rb = filt_term_q[R_SUM_W-1:0];
  reg [R_LO_W-1:0] filt_r_lo_q;
  reg filt_r_carry_q;
  reg [R_SUM_W-R_LO_W-1:0] filt_rb_hi_q;
  wire [R_LO_W:0] filt_r_lo_sum = {1'b0, filt_ra[R_LO_W-1:0]} + {1'b0, filt_rb[R_LO_W-1:0]};
  wire [R_SUM_W-R_LO_W-1:0] filt_r_hi_sum = filt_ra[R_SUM_W-1:R_LO_W] + filt_rb_hi_q +
      {{(R_SUM_W - R_LO_W - 1) {1'b0}}, filt_r_carry_q};
  wire [R_SUM_W-1:0] filt_r_sum = {filt_r_hi_sum, filt_r_lo_q};
  wire filt_r_fits = fits({{(T_W - R_SUM_W) {filt_r_sum[R_SUM_W-1]}}, filt_r_sum}, R_W);
  wire [R_W-1:0] filt_r_new = filt_r_fits ? filt_r_sum[R_W-1:0] :
      filt_r_sum[R_SUM_W-1] ? R_MIN[R_W-1:0] : R_MAX[R_W-1:0];

  // Rate rescale on a dump length change, r first and then the average, each as a shift with its
  // rounding carry and then the sum. A left shift saturates, a right shift rounds half to even.
  wire [3:0] filt_up = filt_next_log2_q - filt_dump_log2_q;
  wire [3:0] filt_down = filt_dump_log2_q - filt_next_log2_q;
  wire filt_rescale_up = (filt_next_log2_q > filt_dump_log2_q);
  wire filt_rescale_down = (filt_next_log2_q < filt_dump_log2_q);
  wire signed [T_W-1:0] filt_r_wide = {{(T_W - R_W) {filt_r_q[R_W-1]}}, filt_r_q};
  wire signed [T_W-1:0] filt_r_avg_wide = {{(T_W - R_W) {filt_r_avg_q[R_W-1]}}, filt_r_avg_q};
  wire signed [T_W-1:0] filt_rescale_in = (filt_state_q == ST_SCALE_A) ? filt_r_avg_wide :
      filt_r_wide;
  wire signed [T_W-1:0] filt_r_up = filt_rescale_in <<< filt_up;
  wire filt_r_up_fits = fits(filt_r_up, R_W);
  wire [R_W-1:0] filt_r_up_sat = filt_r_up_fits ? filt_r_up[R_W-1:0] :
      filt_r_up[T_W-1] ? R_MIN[R_W-1:0] : R_MAX[R_W-1:0];
  // verilator lint_off UNUSEDSIGNAL
  // a right shift cannot leave the rate width
  wire signed [T_W-1:0] filt_r_down = filt_rescale_in >>> filt_down;
  // verilator lint_on UNUSEDSIGNAL

  reg signed [R_W-1:0] filt_scaled_q;
  reg filt_scaled_carry_q;
  reg filt_scaled_sat_q;
  reg signed [R_W-1:0] filt_avg_base_q;
  reg signed [R_W:0] filt_avg_diff_q;
  reg [AVG_LO_W-1:0] filt_avg_lo_q;
  reg filt_avg_half_carry_q;
  reg signed [R_W:0] filt_avg_step_q;
  reg filt_avg_carry_q;
  wire signed [R_W-1:0] filt_scaled_sum = filt_scaled_q + {{(R_W - 1) {1'b0}}, filt_scaled_carry_q};

  // Rate average over about 2^16 samples, loaded into r when the coefficients change. A wide loop
  // leaves a noisy rate behind, which a narrow loop would otherwise take as a rate step and slip.
  wire [4:0] filt_avg_shift = RATE_AVG_LOG2 - {1'b0, filt_next_log2_q};
  wire signed [T_W-1:0] filt_avg_diff_wide = {
    {(T_W - R_W - 1) {filt_avg_diff_q[R_W]}}, filt_avg_diff_q
  };
  // verilator lint_off UNUSEDSIGNAL
  // an average of rates stays within the rate width
  wire signed [T_W-1:0] filt_avg_shifted = filt_avg_diff_wide >>> filt_avg_shift;
  // verilator lint_on UNUSEDSIGNAL

  // The difference and the new average are formed in halves, the low half first with its carry.
  wire signed [R_W:0] filt_avg_base_wide = {filt_avg_base_q[R_W-1], filt_avg_base_q};
  wire signed [R_W:0] filt_avg_r_wide = {filt_r_q[R_W-1], filt_r_q};
  wire [AVG_LO_W:0] filt_avg_diff_lo = {1'b0, filt_avg_r_wide[AVG_LO_W-1:0]} +
      {1'b0, ~filt_avg_base_wide[AVG_LO_W-1:0]} + {{AVG_LO_W{1'b0}}, 1'b1};
  wire [R_W-AVG_LO_W:0] filt_avg_diff_hi = filt_avg_r_wide[R_W:AVG_LO_W] +
      ~filt_avg_base_wide[R_W:AVG_LO_W] + {{(R_W - AVG_LO_W) {1'b0}}, filt_avg_half_carry_q};
  wire [AVG_LO_W:0] filt_avg_new_lo = {1'b0, filt_avg_base_wide[AVG_LO_W-1:0]} +
      {1'b0, filt_avg_step_q[AVG_LO_W-1:0]} + {{AVG_LO_W{1'b0}}, filt_avg_carry_q};
  // verilator lint_off UNUSEDSIGNAL
  // an average of rates stays within the rate width
  wire [R_W-AVG_LO_W:0] filt_avg_new_hi = filt_avg_base_wide[R_W:AVG_LO_W] +
      filt_avg_step_q[R_W:AVG_LO_W] + {{(R_W - AVG_LO_W) {1'b0}}, filt_avg_half_carry_q};
  // verilator lint_on UNUSEDSIGNAL
  wire [R_W-1:0] filt_avg_new = {filt_avg_new_hi[R_W-AVG_LO_W-1:0], filt_avg_lo_q};

  // Samples averaged since the last preset, step or set change, held at the full averaging time
  // of eight average time constants. A younger average still leans on where it started.
  wire [AVG_AGE_W-1:0] filt_avg_age_sum = filt_avg_age_q + ({{(AVG_AGE_W - 1) {1'b0}}, 1'b1} <<
      filt_dump_log2_q);
  wire filt_avg_full = (filt_avg_age_q == AVG_FULL);
  wire [AVG_AGE_W-1:0] filt_avg_age_next = (filt_avg_age_sum >= AVG_FULL) ? AVG_FULL :
      filt_avg_age_sum;

  // step of the frequency integrator
  wire signed [T_W-1:0] filt_f_wide = {{(T_W - F_W) {filt_f_q[F_W-1]}}, filt_f_q};
  wire signed [T_W-1:0] filt_step_sum = filt_f_wide +
      {{(T_W - WORD_W - FRAC_W) {filt_step_q[WORD_W-1]}}, filt_step_q, {FRAC_W{1'b0}}};
  wire signed [T_W-1:0] filt_step_new = clamp(filt_step_sum, F_MAX, F_MIN);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filt_state_q          <= ST_IDLE;
      filt_out_index_q      <= 2'd0;
      filt_f_q              <= {F_W{1'b0}};
      filt_r_q              <= {R_W{1'b0}};
      filt_err_q            <= {ERR_W{1'b0}};
      filt_norm_q           <= 5'd0;
      filt_dump_log2_q      <= 4'd3;
      filt_step_pending_q   <= 1'b0;
      filt_step_q           <= {WORD_W{1'b0}};
      filt_r_avg_q          <= {R_W{1'b0}};
      filt_avg_age_q        <= {AVG_AGE_W{1'b0}};
      filt_term_q           <= {T_W{1'b0}};
      filt_term_index_q     <= 2'd0;
      filt_term_valid_q     <= 1'b0;
      filt_coef_q           <= 66'd0;
      filt_coef_change_q    <= 1'b0;
      filt_req_q            <= 1'b0;
      filt_word_q           <= {WORD_W{1'b0}};
      filt_sat_q            <= 1'b0;
      filt_word_lo_q        <= {FRAC_W{1'b0}};
      filt_word_carry_q     <= 1'b0;
      filt_word_term_q      <= {WORD_HI_W{1'b0}};
      filt_word_hi_q        <= {WORD_HI_W{1'b0}};
      filt_f_lo_q           <= {F_LO_W{1'b0}};
      filt_f_carry_q        <= 1'b0;
      filt_fs_hi_q          <= {(F_SUM_W - F_LO_W) {1'b0}};
      filt_fcy_hi_q         <= {(F_SUM_W - F_LO_W) {1'b0}};
      filt_r_lo_q           <= {R_LO_W{1'b0}};
      filt_r_carry_q        <= 1'b0;
      filt_rb_hi_q          <= {(R_SUM_W - R_LO_W) {1'b0}};
      filt_scaled_q         <= {R_W{1'b0}};
      filt_scaled_carry_q   <= 1'b0;
      filt_scaled_sat_q     <= 1'b0;
      filt_avg_base_q       <= {R_W{1'b0}};
      filt_avg_diff_q       <= {(R_W + 1) {1'b0}};
      filt_avg_lo_q         <= {AVG_LO_W{1'b0}};
      filt_avg_half_carry_q <= 1'b0;
      filt_avg_step_q       <= {(R_W + 1) {1'b0}};
      filt_avg_carry_q      <= 1'b0;
      filt_loop_word_q      <= 1'b0;
    end else begin
      filt_req_q <= 1'b0;
      filt_sat_q <= 1'b0;
      filt_term_valid_q <= 1'b0;

      if (step_req) begin
        filt_step_pending_q <= 1'b1;
        filt_step_q         <= step_word;
      end

      if (filt_prod_valid) begin
        filt_out_index_q <= filt_out_index_q + 2'd1;
      end

      if (preset_req) begin
        // a preset aborts any update in flight
        filt_state_q        <= ST_IDLE;
        filt_f_q            <= {preset_word, {FRAC_W{1'b0}}};
        filt_r_q            <= {R_W{1'b0}};
        filt_r_avg_q        <= {R_W{1'b0}};
        filt_avg_age_q      <= {AVG_AGE_W{1'b0}};
        filt_step_pending_q <= 1'b0;
        filt_req_q          <= 1'b1;
        filt_word_q         <= preset_word;
      end else begin
        case (filt_state_q)
          ST_IDLE: begin
            if (filt_mul_valid) begin
              filt_state_q       <= ST_WAIT_ERR;
              filt_out_index_q   <= 2'd0;
              filt_norm_q        <= recip_norm;
              filt_dump_log2_q   <= dump_log2;
              filt_coef_q        <= {coef_k3, coef_k2, coef_k1};
              filt_coef_change_q <= ({coef_k3, coef_k2, coef_k1} != filt_coef_q);
            end else if (filt_step_pending_q && !step_req) begin
              filt_step_pending_q <= 1'b0;
              filt_avg_age_q      <= {AVG_AGE_W{1'b0}};
              filt_f_q            <= filt_step_new[F_W-1:0];
              filt_sat_q          <= (filt_step_new != filt_step_sum);
              filt_word_lo_q      <= filt_step_new[FRAC_W-1:0];
              filt_word_hi_q      <= filt_step_new[T_W-1:FRAC_W];
              filt_loop_word_q    <= 1'b0;
              filt_state_q        <= ST_WORD;
            end
          end
          ST_WAIT_ERR: begin
            if (filt_prod_valid) begin
              filt_err_q   <= filt_err_sat;
              filt_sat_q   <= filt_err_hi | filt_err_lo;
              filt_state_q <= ST_K1;
            end
          end
          ST_K1:   filt_state_q <= ST_K2;
          ST_K2:   filt_state_q <= ST_K3;
          ST_K3:   filt_state_q <= ST_WAIT_PROD;
          ST_WAIT_PROD: begin
            // Aligned products are registered first. K1 e starts the word, whose high half
            // follows in the K2 e clock together with the low half of f, and the K3 e clock
            // sends the word, ends f and starts r.
            if (filt_prod_valid) begin
              filt_term_q       <= filt_term;
              filt_term_index_q <= filt_out_index_q;
              filt_term_valid_q <= 1'b1;
            end
            if (filt_term_valid_q) begin
              case (filt_term_index_q)
                2'd1: begin
                  filt_word_lo_q    <= filt_word_lo_sum[FRAC_W-1:0];
                  filt_word_carry_q <= filt_word_lo_sum[FRAC_W];
                  filt_word_term_q  <= filt_term_q[T_W-1:FRAC_W];
                end
                2'd2: begin
                  filt_word_hi_q <= filt_word_hi_sum;
                  filt_f_lo_q    <= filt_f_lo_sum[F_LO_W-1:0];
                  filt_f_carry_q <= filt_f_lo_sum[F_LO_W];
                  filt_fs_hi_q   <= filt_fs[F_SUM_W-1:F_LO_W];
                  filt_fcy_hi_q  <= filt_fcy[F_SUM_W-1:F_LO_W];
                end
                default: begin
                  filt_req_q       <= 1'b1;
                  filt_word_q      <= filt_word_new;
                  filt_f_q         <= filt_f_new;
                  filt_sat_q       <= ~filt_f_fits | ~filt_word_fits;
                  filt_r_lo_q      <= filt_r_lo_sum[R_LO_W-1:0];
                  filt_r_carry_q   <= filt_r_lo_sum[R_LO_W];
                  filt_rb_hi_q     <= filt_rb[R_SUM_W-1:R_LO_W];
                  filt_loop_word_q <= 1'b1;
                  filt_state_q     <= ST_WORD;
                end
              endcase
            end
          end
          ST_WORD: begin
            // r of a loop update is completed here. A step sends its word from here and
            // leaves r untouched.
            filt_state_q <= ST_SCALE_R;
            if (filt_loop_word_q) begin
              filt_r_q   <= filt_r_new;
              filt_sat_q <= ~filt_r_fits;
            end else begin
              filt_req_q  <= 1'b1;
              filt_word_q <= filt_word_new;
              filt_sat_q  <= ~filt_word_fits;
            end
          end
          ST_SCALE_R, ST_SCALE_A: begin
            filt_scaled_q <= filt_rescale_up ? filt_r_up_sat : filt_r_down[R_W-1:0];
            filt_scaled_carry_q <= filt_rescale_down & round_carry(
                filt_rescale_in, {1'b0, filt_down}
            );
            filt_scaled_sat_q <= filt_rescale_up & ~filt_r_up_fits;
            filt_state_q <= (filt_state_q == ST_SCALE_R) ? ST_ROUND_R : ST_ROUND_A;
          end
          ST_ROUND_R: begin
            filt_r_q     <= filt_scaled_sum;
            filt_sat_q   <= filt_scaled_sat_q;
            filt_state_q <= ST_SCALE_A;
          end
          ST_ROUND_A: begin
            filt_avg_base_q <= filt_scaled_sum;
            filt_state_q    <= ST_AVG_DIFF;
          end
          ST_AVG_DIFF: begin
            filt_avg_diff_q[AVG_LO_W-1:0] <= filt_avg_diff_lo[AVG_LO_W-1:0];
            filt_avg_half_carry_q <= filt_avg_diff_lo[AVG_LO_W];
            filt_state_q <= ST_AVG_HI;
          end
          ST_AVG_HI: begin
            filt_avg_diff_q[R_W:AVG_LO_W] <= filt_avg_diff_hi;
            filt_state_q <= ST_AVG_STEP;
          end
          ST_AVG_STEP: begin
            filt_avg_step_q  <= filt_avg_shifted[R_W:0];
            filt_avg_carry_q <= round_carry(filt_avg_diff_wide, filt_avg_shift);
            filt_state_q     <= ST_RATE_LO;
          end
          ST_RATE_LO: begin
            filt_avg_lo_q         <= filt_avg_new_lo[AVG_LO_W-1:0];
            filt_avg_half_carry_q <= filt_avg_new_lo[AVG_LO_W];
            filt_state_q          <= ST_RATE;
          end
          ST_RATE: begin
            filt_r_avg_q   <= filt_avg_new[R_W-1:0];
            filt_avg_age_q <= filt_avg_age_next;
            if (filt_coef_change_q) begin
              filt_avg_age_q <= {AVG_AGE_W{1'b0}};
              if (filt_avg_full) begin
                filt_r_q <= filt_avg_new[R_W-1:0];
              end
            end
            filt_dump_log2_q <= filt_next_log2_q;
            filt_state_q     <= ST_IDLE;
          end
          default: filt_state_q <= ST_IDLE;
        endcase
      end
    end
  end

  assign nco_req = filt_req_q;
  assign nco_req_word = filt_word_q;
  assign filt_err = filt_err_q;
  assign filt_freq = filt_f_q[F_W-1:FRAC_W];
  // The rate readout is the average, because r ripples with any modulation left in the error.
  assign filt_rate = filt_r_avg_q[R_W-1:16];
  assign evt_sat = filt_sat_q;

endmodule
