// Carrier loop of the suppressed-carrier demodulator
//
// Once a symbol the symbol-instant I and Q are normalized by the reciprocal of the amplitude
// estimate, and a decision-directed detector gives the phase error while the cross product of the
// squared (BPSK) or fourth-powered (QPSK) symbols of consecutive symbols gives the FLL error. A
// third-order filter, or the FLL alone during pull-in, then moves the frequency integrator (the
// carrier word with 32 fraction bits) and the rate integrator, and the new word leaves for the
// derotator. All products go through one pipelined multiplier on a fixed 33-step schedule, so
// symbol strobes must be at least 33 clocks apart.
module rbx_sctc_costas (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        loop_clear,
    input  wire        preset_load,
    input  wire [39:0] preset_word,
    input  wire        fll_en,
    input  wire        hold,
    input  wire        cfg_load,
    input  wire        cfg_qpsk,
    input  wire [21:0] coef_k1,
    input  wire [21:0] coef_k2,
    input  wire [21:0] coef_k3,
    input  wire [21:0] coef_fll,
    input  wire [24:0] amp_recip,
    input  wire [ 4:0] amp_norm,
    input  wire        symbol,
    input  wire [17:0] sym_i,
    input  wire [17:0] sym_q,
    output wire        freq_load,
    output wire [39:0] freq_word,
    output wire [39:0] loop_freq,
    output wire [39:0] loop_rate,
    output wire [23:0] loop_err,
    output wire [23:0] loop_fll_err,
    output wire        busy,
    output wire        evt_sat,
    output wire        sat_seen
);

  // verilator lint_off UNUSEDPARAM
  // shared include, this module uses only some of its fields
  `include "rbx_sctc_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer IN_W = RBX_SCTC_FILT_W;
  localparam integer WORD_W = RBX_SCTC_CL_WORD_W;
  localparam integer FRAC_W = RBX_SCTC_CL_FRAC_W;
  localparam integer F_W = RBX_SCTC_CL_F_W;
  localparam integer R_W = RBX_SCTC_CL_R_W;
  localparam integer ERR_W = RBX_SCTC_CL_ERR_W;
  localparam integer FLL_W = RBX_SCTC_CL_FLL_W;
  localparam integer FLL_FRAC = RBX_SCTC_CL_FLL_FRAC;
  localparam integer COEF_W = RBX_SCTC_CL_COEF_W;
  localparam integer RECIP_W = RBX_SCTC_CL_RECIP_W;
  localparam integer NORM_W = RBX_SCTC_CL_NORM_W;
  localparam integer T_W = 84;
  localparam integer MUL_A_W = 25;
  localparam integer MUL_B_W = 26;
  localparam integer P_W = MUL_A_W + MUL_B_W;
  // 16 x 16 products, and coefficient terms below 2^71 in magnitude
  localparam integer SQ_W = 2 * FLL_W;
  localparam integer TERM_W = F_W + 1;
  localparam integer MUL_STAGES = 3;
  localparam [5:0] LAST_STEP = RBX_SCTC_CL_STEPS[5:0] - 6'd1;

  // schedule, a product issued in step s is read in step s + 3
  localparam [5:0] ST_IDLE = 6'd0;
  localparam [5:0] ST_MUL_I = 6'd1;
  localparam [5:0] ST_MUL_Q = 6'd2;
  localparam [5:0] ST_NORM_I = 6'd4;
  localparam [5:0] ST_NORM_Q = 6'd5;
  localparam [5:0] ST_DETECT = 6'd6;
  localparam [5:0] ST_SQ1_II = 6'd7;
  localparam [5:0] ST_SQ1_QQ = 6'd8;
  localparam [5:0] ST_SQ1_IQ = 6'd9;
  localparam [5:0] ST_SQ1_CAP_II = 6'd10;
  localparam [5:0] ST_SQ1_CAP_QQ = 6'd11;
  localparam [5:0] ST_SQ1_SUM = 6'd12;
  localparam [5:0] ST_SQ2_II = 6'd13;
  localparam [5:0] ST_SQ2_QQ = 6'd14;
  localparam [5:0] ST_SQ2_IQ = 6'd15;
  localparam [5:0] ST_SQ2_CAP_II = 6'd16;
  localparam [5:0] ST_SQ2_CAP_QQ = 6'd17;
  localparam [5:0] ST_SQ2_SUM = 6'd18;
  localparam [5:0] ST_CROSS_A = 6'd19;
  localparam [5:0] ST_CROSS_B = 6'd20;
  localparam [5:0] ST_CROSS_CAP = 6'd22;
  localparam [5:0] ST_FLL_ERR = 6'd23;
  localparam [5:0] ST_MUL_K1 = 6'd24;
  localparam [5:0] ST_MUL_K2 = 6'd25;
  localparam [5:0] ST_MUL_K3 = 6'd26;
  localparam [5:0] ST_MUL_KF = 6'd27;
  localparam [5:0] ST_TERM_K1 = 6'd27;
  localparam [5:0] ST_TERM_K2 = 6'd28;
  localparam [5:0] ST_TERM_K3 = 6'd29;
  localparam [5:0] ST_TERM_KF = 6'd30;
  localparam [5:0] ST_WORD = 6'd31;
  localparam [5:0] ST_RATE = 6'd32;

  // right shift rounded half to even, shift of 0 passes the value
  function signed [T_W-1:0] round_shift;
    input signed [T_W-1:0] value;
    input [5:0] shift;
    reg signed [T_W-1:0] half;
    begin
      if (shift == 6'd0) begin
        round_shift = value;
      end else begin
        half = ({{(T_W - 1) {1'b0}}, 1'b1} <<< (shift - 6'd1)) - 1;
        round_shift = (value + half + $signed({{(T_W - 1) {1'b0}}, value[{1'b0, shift}]})) >>>
            shift;
      end
    end
  endfunction

  // limits of a signed width inside T_W
  function signed [T_W-1:0] upper_of;
    input integer width;
    begin
      upper_of = ({{(T_W - 1) {1'b0}}, 1'b1} <<< (width - 1)) - 1;
    end
  endfunction

  function signed [T_W-1:0] clamp;
    input signed [T_W-1:0] value;
    input integer width;
    begin
      if (value > upper_of(width)) begin
        clamp = upper_of(width);
      end else if (value < -upper_of(width) - 1) begin
        clamp = -upper_of(width) - 1;
      end else begin
        clamp = value;
      end
    end
  endfunction

  function clamped;
    input signed [T_W-1:0] value;
    input integer width;
    begin
      clamped = (value > upper_of(width)) || (value < -upper_of(width) - 1);
    end
  endfunction

  // coefficient product m e 2^-s to 32 fraction bits of the word
  function signed [T_W-1:0] scale_term;
    input signed [P_W-1:0] product;
    input [5:0] shift;
    reg signed [T_W-1:0] wide;
    begin
      wide = {{(T_W - P_W) {product[P_W-1]}}, product};
      if (shift <= 6'd32) begin
        scale_term = wide <<< (6'd32 - shift);
      end else begin
        scale_term = round_shift(wide, shift - 6'd32);
      end
    end
  endfunction

  // sign decisions, zero counts as positive
  function signed [T_W-1:0] signed_by;
    input signed [T_W-1:0] value;
    input negative;
    begin
      signed_by = negative ? -value : value;
    end
  endfunction

  reg [5:0] cl_step_q;
  reg cl_qpsk_q;
  reg [COEF_W-1:0] cl_k1_q;
  reg [COEF_W-1:0] cl_k2_q;
  reg [COEF_W-1:0] cl_k3_q;
  reg [COEF_W-1:0] cl_kf_q;
  reg cl_fll_q;
  reg cl_hold_q;
  reg signed [IN_W-1:0] cl_i_q;
  reg signed [IN_W-1:0] cl_q_q;
  reg [RECIP_W-1:0] cl_recip_q;
  reg [5:0] cl_norm_shift_q;
  reg signed [ERR_W-1:0] cl_in_i_q;
  reg signed [ERR_W-1:0] cl_in_q_q;
  reg signed [ERR_W-1:0] cl_err_q;
  reg signed [FLL_W-1:0] cl_fi_q;
  reg signed [FLL_W-1:0] cl_fq_q;
  reg signed [SQ_W-1:0] cl_sq_ii_q;
  reg signed [SQ_W-1:0] cl_sq_qq_q;
  reg signed [FLL_W-1:0] cl_zi_q;
  reg signed [FLL_W-1:0] cl_zq_q;
  reg signed [FLL_W-1:0] cl_prev_zi_q;
  reg signed [FLL_W-1:0] cl_prev_zq_q;
  reg cl_hist_q;
  reg signed [SQ_W-1:0] cl_cross_q;
  reg signed [ERR_W-1:0] cl_fll_err_q;
  reg signed [TERM_W-1:0] cl_t1_q;
  reg signed [TERM_W-1:0] cl_t2_q;
  reg signed [TERM_W-1:0] cl_t3_q;
  reg signed [TERM_W-1:0] cl_tf_q;
  reg signed [F_W-1:0] cl_f_q;
  reg signed [R_W-1:0] cl_r_q;
  reg [WORD_W-1:0] cl_word_q;
  reg cl_load_q;
  reg cl_sat_acc_q;
  reg cl_evt_sat_q;
  reg cl_sat_seen_q;

  // shared multiplier
  reg signed [MUL_A_W-1:0] cl_mul_a;
  reg signed [MUL_B_W-1:0] cl_mul_b;
  // the schedule fixes when each product is read
  // verilator lint_off UNUSEDSIGNAL
  wire cl_mul_out_valid;
  // verilator lint_on UNUSEDSIGNAL
  wire signed [P_W-1:0] cl_mul_p;
  wire signed [T_W-1:0] cl_prod = {{(T_W - P_W) {cl_mul_p[P_W-1]}}, cl_mul_p};

  wire cl_costas_run = ~cl_fll_q & ~cl_hold_q;
  wire cl_fll_run = cl_fll_q & ~cl_hold_q;
  wire signed [ERR_W-1:0] cl_err_used = cl_costas_run ? cl_err_q : {ERR_W{1'b0}};
  wire signed [ERR_W-1:0] cl_fll_used = cl_fll_run ? cl_fll_err_q : {ERR_W{1'b0}};

  always @(*) begin
    cl_mul_a = {MUL_A_W{1'b0}};
    cl_mul_b = {MUL_B_W{1'b0}};
    case (cl_step_q)
      ST_MUL_I: begin
        cl_mul_a = {{(MUL_A_W - IN_W) {cl_i_q[IN_W-1]}}, cl_i_q};
        cl_mul_b = {1'b0, cl_recip_q};
      end
      ST_MUL_Q: begin
        cl_mul_a = {{(MUL_A_W - IN_W) {cl_q_q[IN_W-1]}}, cl_q_q};
        cl_mul_b = {1'b0, cl_recip_q};
      end
      ST_SQ1_II: begin
        cl_mul_a = {{(MUL_A_W - FLL_W) {cl_fi_q[FLL_W-1]}}, cl_fi_q};
        cl_mul_b = {{(MUL_B_W - FLL_W) {cl_fi_q[FLL_W-1]}}, cl_fi_q};
      end
      ST_SQ1_QQ: begin
        cl_mul_a = {{(MUL_A_W - FLL_W) {cl_fq_q[FLL_W-1]}}, cl_fq_q};
        cl_mul_b = {{(MUL_B_W - FLL_W) {cl_fq_q[FLL_W-1]}}, cl_fq_q};
      end
      ST_SQ1_IQ: begin
        cl_mul_a = {{(MUL_A_W - FLL_W) {cl_fi_q[FLL_W-1]}}, cl_fi_q};
        cl_mul_b = {{(MUL_B_W - FLL_W) {cl_fq_q[FLL_W-1]}}, cl_fq_q};
      end
      ST_SQ2_II: begin
        cl_mul_a = {{(MUL_A_W - FLL_W) {cl_zi_q[FLL_W-1]}}, cl_zi_q};
        cl_mul_b = {{(MUL_B_W - FLL_W) {cl_zi_q[FLL_W-1]}}, cl_zi_q};
      end
      ST_SQ2_QQ: begin
        cl_mul_a = {{(MUL_A_W - FLL_W) {cl_zq_q[FLL_W-1]}}, cl_zq_q};
        cl_mul_b = {{(MUL_B_W - FLL_W) {cl_zq_q[FLL_W-1]}}, cl_zq_q};
      end
      ST_SQ2_IQ: begin
        cl_mul_a = {{(MUL_A_W - FLL_W) {cl_zi_q[FLL_W-1]}}, cl_zi_q};
        cl_mul_b = {{(MUL_B_W - FLL_W) {cl_zq_q[FLL_W-1]}}, cl_zq_q};
      end
      ST_CROSS_A: begin
        cl_mul_a = {{(MUL_A_W - FLL_W) {cl_zq_q[FLL_W-1]}}, cl_zq_q};
        cl_mul_b = {{(MUL_B_W - FLL_W) {cl_prev_zi_q[FLL_W-1]}}, cl_prev_zi_q};
      end
      ST_CROSS_B: begin
        cl_mul_a = {{(MUL_A_W - FLL_W) {cl_zi_q[FLL_W-1]}}, cl_zi_q};
        cl_mul_b = {{(MUL_B_W - FLL_W) {cl_prev_zq_q[FLL_W-1]}}, cl_prev_zq_q};
      end
      ST_MUL_K1: begin
        cl_mul_a = {{(MUL_A_W - ERR_W) {cl_err_used[ERR_W-1]}}, cl_err_used};
        cl_mul_b = {10'd0, cl_k1_q[15:0]};
      end
      ST_MUL_K2: begin
        cl_mul_a = {{(MUL_A_W - ERR_W) {cl_err_used[ERR_W-1]}}, cl_err_used};
        cl_mul_b = {10'd0, cl_k2_q[15:0]};
      end
      ST_MUL_K3: begin
        cl_mul_a = {{(MUL_A_W - ERR_W) {cl_err_used[ERR_W-1]}}, cl_err_used};
        cl_mul_b = {10'd0, cl_k3_q[15:0]};
      end
      ST_MUL_KF: begin
        cl_mul_a = {{(MUL_A_W - ERR_W) {cl_fll_used[ERR_W-1]}}, cl_fll_used};
        cl_mul_b = {10'd0, cl_kf_q[15:0]};
      end
      default: begin
        cl_mul_a = {MUL_A_W{1'b0}};
        cl_mul_b = {MUL_B_W{1'b0}};
      end
    endcase
  end

  rbx_mul #(
      .A_W(MUL_A_W),
      .B_W(MUL_B_W),
      .STAGES(MUL_STAGES)
  ) u_mul (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(1'b1),
      .a(cl_mul_a),
      .b(cl_mul_b),
      .out_valid(cl_mul_out_valid),
      .p(cl_mul_p)
  );

  // detector sums
  wire signed [T_W-1:0] cl_in_i_t = {{(T_W - ERR_W) {cl_in_i_q[ERR_W-1]}}, cl_in_i_q};
  wire signed [T_W-1:0] cl_in_q_t = {{(T_W - ERR_W) {cl_in_q_q[ERR_W-1]}}, cl_in_q_q};
  wire signed [T_W-1:0] cl_pd_bpsk = signed_by(cl_in_q_t, cl_in_i_q[ERR_W-1]);
  wire signed [T_W-1:0] cl_pd_qpsk = round_shift(
      signed_by(cl_in_q_t, cl_in_i_q[ERR_W-1]) - signed_by(cl_in_i_t, cl_in_q_q[ERR_W-1]), 6'd1
  );
  wire signed [T_W-1:0] cl_pd = cl_qpsk_q ? cl_pd_qpsk : cl_pd_bpsk;

  // FLL sums
  wire signed [T_W-1:0] cl_sq_ii_t = {{(T_W - SQ_W) {cl_sq_ii_q[SQ_W-1]}}, cl_sq_ii_q};
  wire signed [T_W-1:0] cl_sq_qq_t = {{(T_W - SQ_W) {cl_sq_qq_q[SQ_W-1]}}, cl_sq_qq_q};
  wire signed [T_W-1:0] cl_cross_t = {{(T_W - SQ_W) {cl_cross_q[SQ_W-1]}}, cl_cross_q};
  wire signed [T_W-1:0] cl_z_re = round_shift(cl_sq_ii_t - cl_sq_qq_t, FLL_FRAC[5:0]);
  wire signed [T_W-1:0] cl_z_im = round_shift(cl_prod, FLL_FRAC[5:0] - 6'd1);
  wire [5:0] cl_fll_drop = cl_qpsk_q ? RBX_SCTC_CL_FLL_DROP_QPSK[5:0] :
      RBX_SCTC_CL_FLL_DROP_BPSK[5:0];
  wire signed [T_W-1:0] cl_fll_sum = round_shift(cl_cross_t - cl_prod, cl_fll_drop);

  // loop sums
  wire signed [T_W-1:0] cl_f_t = {{(T_W - F_W) {cl_f_q[F_W-1]}}, cl_f_q};
  wire signed [T_W-1:0] cl_r_t = {{(T_W - R_W) {cl_r_q[R_W-1]}}, cl_r_q};
  wire signed [T_W-1:0] cl_t1_t = {{(T_W - TERM_W) {cl_t1_q[TERM_W-1]}}, cl_t1_q};
  wire signed [T_W-1:0] cl_t2_t = {{(T_W - TERM_W) {cl_t2_q[TERM_W-1]}}, cl_t2_q};
  wire signed [T_W-1:0] cl_t3_t = {{(T_W - TERM_W) {cl_t3_q[TERM_W-1]}}, cl_t3_q};
  wire signed [T_W-1:0] cl_tf_t = {{(T_W - TERM_W) {cl_tf_q[TERM_W-1]}}, cl_tf_q};
  wire signed [T_W-1:0] cl_word_sum = round_shift(cl_f_t + cl_t1_t, FRAC_W[5:0]);
  wire signed [T_W-1:0] cl_r_used = cl_costas_run ? cl_r_t : {T_W{1'b0}};
  wire signed [T_W-1:0] cl_f_sum = cl_f_t + cl_t2_t + cl_tf_t + cl_r_used;
  wire signed [T_W-1:0] cl_r_sum = cl_r_t + cl_t3_t;
  wire signed [F_W-1:0] cl_preset_f = {preset_word, {FRAC_W{1'b0}}};

  // Clamped results, of which only the low bits are read because the clamp leaves the upper ones
  // as copies of the sign.
  // verilator lint_off UNUSEDSIGNAL
  wire signed [T_W-1:0] cl_norm_c = clamp(round_shift(cl_prod, cl_norm_shift_q), ERR_W);
  wire signed [T_W-1:0] cl_pd_c = clamp(cl_pd, ERR_W);
  wire signed [T_W-1:0] cl_fi_c = clamp(round_shift(cl_in_i_t, 6'd16 - FLL_FRAC[5:0]), FLL_W);
  wire signed [T_W-1:0] cl_fq_c = clamp(round_shift(cl_in_q_t, 6'd16 - FLL_FRAC[5:0]), FLL_W);
  wire signed [T_W-1:0] cl_z_re_c = clamp(cl_z_re, FLL_W);
  wire signed [T_W-1:0] cl_z_im_c = clamp(cl_z_im, FLL_W);
  wire signed [T_W-1:0] cl_fll_c = clamp(cl_fll_sum, ERR_W);
  wire signed [T_W-1:0] cl_word_c = clamp(cl_word_sum, WORD_W);
  wire signed [T_W-1:0] cl_f_c = clamp(cl_f_sum, F_W);
  wire signed [T_W-1:0] cl_r_c = clamp(cl_r_sum, R_W);
  // verilator lint_on UNUSEDSIGNAL

  // coefficient of the term read in this step
  reg [5:0] cl_term_shift;

  always @(*) begin
    case (cl_step_q)
      ST_TERM_K1: cl_term_shift = cl_k1_q[21:16];
      ST_TERM_K2: cl_term_shift = cl_k2_q[21:16];
      ST_TERM_K3: cl_term_shift = cl_k3_q[21:16];
      default: cl_term_shift = cl_kf_q[21:16];
    endcase
  end

  wire signed [T_W-1:0] cl_term = scale_term(cl_mul_p, cl_term_shift);
  // verilator lint_off UNUSEDSIGNAL
  wire signed [T_W-1:0] cl_term_c = clamp(cl_term, F_W);
  // verilator lint_on UNUSEDSIGNAL

  wire [5:0] cl_norm_shift = (amp_norm >= RBX_SCTC_CL_NORM_BASE[NORM_W-1:0]) ? 6'd0 :
      RBX_SCTC_CL_NORM_BASE[5:0] - {1'b0, amp_norm};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cl_step_q       <= ST_IDLE;
      cl_qpsk_q       <= 1'b0;
      cl_k1_q         <= {COEF_W{1'b0}};
      cl_k2_q         <= {COEF_W{1'b0}};
      cl_k3_q         <= {COEF_W{1'b0}};
      cl_kf_q         <= {COEF_W{1'b0}};
      cl_fll_q        <= 1'b0;
      cl_hold_q       <= 1'b0;
      cl_i_q          <= {IN_W{1'b0}};
      cl_q_q          <= {IN_W{1'b0}};
      cl_recip_q      <= {RECIP_W{1'b0}};
      cl_norm_shift_q <= 6'd0;
      cl_in_i_q       <= {ERR_W{1'b0}};
      cl_in_q_q       <= {ERR_W{1'b0}};
      cl_err_q        <= {ERR_W{1'b0}};
      cl_fi_q         <= {FLL_W{1'b0}};
      cl_fq_q         <= {FLL_W{1'b0}};
      cl_sq_ii_q      <= {SQ_W{1'b0}};
      cl_sq_qq_q      <= {SQ_W{1'b0}};
      cl_zi_q         <= {FLL_W{1'b0}};
      cl_zq_q         <= {FLL_W{1'b0}};
      cl_prev_zi_q    <= {FLL_W{1'b0}};
      cl_prev_zq_q    <= {FLL_W{1'b0}};
      cl_hist_q       <= 1'b0;
      cl_cross_q      <= {SQ_W{1'b0}};
      cl_fll_err_q    <= {ERR_W{1'b0}};
      cl_t1_q         <= {TERM_W{1'b0}};
      cl_t2_q         <= {TERM_W{1'b0}};
      cl_t3_q         <= {TERM_W{1'b0}};
      cl_tf_q         <= {TERM_W{1'b0}};
      cl_f_q          <= {F_W{1'b0}};
      cl_r_q          <= {R_W{1'b0}};
      cl_word_q       <= {WORD_W{1'b0}};
      cl_load_q       <= 1'b0;
      cl_sat_acc_q    <= 1'b0;
      cl_evt_sat_q    <= 1'b0;
      cl_sat_seen_q   <= 1'b0;
    end else begin
      cl_load_q    <= 1'b0;
      cl_evt_sat_q <= 1'b0;

      // Clear and preset abandon an update in flight, so the word they send is the last one.
      if (loop_clear) begin
        cl_step_q     <= ST_IDLE;
        cl_f_q        <= {F_W{1'b0}};
        cl_r_q        <= {R_W{1'b0}};
        cl_hist_q     <= 1'b0;
        cl_err_q      <= {ERR_W{1'b0}};
        cl_fll_err_q  <= {ERR_W{1'b0}};
        cl_word_q     <= {WORD_W{1'b0}};
        cl_load_q     <= 1'b1;
        cl_sat_seen_q <= 1'b0;
      end else if (preset_load) begin
        cl_step_q <= ST_IDLE;
        cl_f_q    <= cl_preset_f;
        cl_r_q    <= {R_W{1'b0}};
        cl_hist_q <= 1'b0;
        cl_word_q <= preset_word;
        cl_load_q <= 1'b1;
      end else begin
        if (cl_step_q == LAST_STEP) begin
          cl_step_q <= ST_IDLE;
        end else if (cl_step_q != ST_IDLE) begin
          cl_step_q <= cl_step_q + 6'd1;
        end

        case (cl_step_q)
          ST_IDLE: begin
            if (symbol) begin
              cl_step_q       <= ST_MUL_I;
              cl_i_q          <= sym_i;
              cl_q_q          <= sym_q;
              cl_recip_q      <= amp_recip;
              cl_norm_shift_q <= cl_norm_shift;
              cl_fll_q        <= fll_en;
              cl_hold_q       <= hold;
              cl_sat_acc_q    <= 1'b0;
              if (cfg_load) begin
                cl_qpsk_q <= cfg_qpsk;
                cl_k1_q   <= coef_k1;
                cl_k2_q   <= coef_k2;
                cl_k3_q   <= coef_k3;
                cl_kf_q   <= coef_fll;
              end
            end
          end

          // normalized rails
          ST_NORM_I: begin
            cl_in_i_q <= cl_norm_c[ERR_W-1:0];
          end
          ST_NORM_Q: begin
            cl_in_q_q <= cl_norm_c[ERR_W-1:0];
          end

          // phase detector and FLL inputs
          ST_DETECT: begin
            cl_err_q <= cl_pd_c[ERR_W-1:0];
            if (clamped(cl_pd, ERR_W)) begin
              cl_sat_acc_q <= 1'b1;
            end
            cl_fi_q <= cl_fi_c[FLL_W-1:0];
            cl_fq_q <= cl_fq_c[FLL_W-1:0];
          end

          // symbol squared, and squared again for QPSK
          ST_SQ1_CAP_II, ST_SQ2_CAP_II: begin
            cl_sq_ii_q <= cl_prod[SQ_W-1:0];
          end
          ST_SQ1_CAP_QQ, ST_SQ2_CAP_QQ: begin
            cl_sq_qq_q <= cl_prod[SQ_W-1:0];
          end
          ST_SQ1_SUM: begin
            cl_zi_q <= cl_z_re_c[FLL_W-1:0];
            cl_zq_q <= cl_z_im_c[FLL_W-1:0];
          end
          ST_SQ2_SUM: begin
            if (cl_qpsk_q) begin
              cl_zi_q <= cl_z_re_c[FLL_W-1:0];
              cl_zq_q <= cl_z_im_c[FLL_W-1:0];
            end
          end

          // cross product with the previous symbol
          ST_CROSS_CAP: begin
            cl_cross_q <= cl_prod[SQ_W-1:0];
          end
          ST_FLL_ERR: begin
            cl_fll_err_q <= cl_hist_q ? cl_fll_c[ERR_W-1:0] : {ERR_W{1'b0}};
            if (cl_fll_run && cl_hist_q && clamped(cl_fll_sum, ERR_W)) begin
              cl_sat_acc_q <= 1'b1;
            end
            cl_prev_zi_q <= cl_zi_q;
            cl_prev_zq_q <= cl_zq_q;
            cl_hist_q    <= ~cl_hold_q;
          end

          // coefficient terms
          ST_TERM_K1: begin
            cl_t1_q <= cl_term_c[TERM_W-1:0];
            if (clamped(cl_term, F_W)) begin
              cl_sat_acc_q <= 1'b1;
            end
          end
          ST_TERM_K2: begin
            cl_t2_q <= cl_term[TERM_W-1:0];
          end
          ST_TERM_K3: begin
            cl_t3_q <= cl_term[TERM_W-1:0];
          end
          ST_TERM_KF: begin
            cl_tf_q <= cl_term_c[TERM_W-1:0];
            if (clamped(cl_term, F_W)) begin
              cl_sat_acc_q <= 1'b1;
            end
          end

          // word from the integrator before the update, then the integrators
          ST_WORD: begin
            cl_word_q <= cl_word_c[WORD_W-1:0];
            cl_load_q <= 1'b1;
            if (!cl_hold_q) begin
              cl_f_q <= cl_f_c[F_W-1:0];
            end
            if (clamped(cl_word_sum, WORD_W) || (!cl_hold_q && clamped(cl_f_sum, F_W))) begin
              cl_sat_acc_q <= 1'b1;
            end
          end
          ST_RATE: begin
            if (cl_costas_run) begin
              cl_r_q <= cl_r_c[R_W-1:0];
            end
            if ((cl_costas_run && clamped(cl_r_sum, R_W)) || cl_sat_acc_q) begin
              cl_evt_sat_q  <= 1'b1;
              cl_sat_seen_q <= 1'b1;
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  assign freq_load = cl_load_q;
  assign freq_word = cl_word_q;
  assign loop_freq = cl_f_q[F_W-1:FRAC_W];
  assign loop_rate = cl_r_q[R_W-1:RBX_SCTC_CL_RATE_DROP];
  assign loop_err = cl_err_q;
  assign loop_fll_err = cl_fll_err_q;
  assign busy = (cl_step_q != ST_IDLE);
  assign evt_sat = cl_evt_sat_q;
  assign sat_seen = cl_sat_seen_q;

endmodule
