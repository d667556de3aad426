// Farrow interpolator and symbol NCO of the suppressed-carrier demodulator
//
// The NCO keeps the time of the next output in input samples and advances it by r / 4 at every
// output, so each output lies between the second and third newest input at the NCO's fraction mu.
// A piecewise parabolic interpolator (alpha one half) forms its two coefficients from four inputs
// with adders and evaluates them by Horner's rule on one pipelined multiplier per rail, used twice
// an output. The step r / 4 comes from the symbol word and k by a serial division after every
// change of either, and the timing loop's correction is added to it at every input strobe.
module rbx_sctc_farrow (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [31:0] sym_freq,
    input  wire [ 2:0] k,
    input  wire [23:0] corr,
    input  wire        in_valid,
    input  wire [17:0] in_i,
    input  wire [17:0] in_q,
    output wire        out_valid,
    output wire [17:0] out_i,
    output wire [17:0] out_q,
    output wire        out_sym,
    output wire [15:0] out_mu,
    output wire        out_sat,
    output wire        step_sat
);

  // verilator lint_off UNUSEDPARAM
  // shared include, this module uses only some of its fields
  `include "rbx_sctc_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer W = RBX_SCTC_FILT_W;
  localparam integer FRAC_W = RBX_SCTC_FAR_FRAC_W;
  localparam integer ACC_W = RBX_SCTC_FAR_ACC_W;
  localparam integer STEP_W = RBX_SCTC_FAR_STEP_W;
  localparam integer CORR_W = RBX_SCTC_FAR_CORR_W;
  localparam integer MU_W = RBX_SCTC_FAR_MU_W;
  localparam integer GUARD = RBX_SCTC_FAR_GUARD;
  localparam integer DIV_W = RBX_SCTC_SYM_W + RBX_SCTC_FAR_SHIFT + RBX_SCTC_K_MAX;
  localparam integer REM_W = DIV_W + 1;
  localparam integer COUNT_W = 7;
  localparam integer SUM_W = STEP_W + 2;
  localparam integer C2_W = W + 2;
  localparam integer C1_W = W + 3;
  localparam integer A_W = C1_W + GUARD + 1;
  localparam integer B_W = MU_W + 2;
  localparam integer P_W = A_W + B_W;
  localparam integer MU_DROP = MU_W + 1 - GUARD;
  localparam integer Y_DROP = MU_W + 1 + GUARD + 1;
  localparam integer Y_SUM_W = P_W + 1;
  localparam integer Y_W = Y_SUM_W - Y_DROP + 1;
  localparam integer DIV_LAST = RBX_SCTC_FAR_DIV_STEPS - 1;
  localparam [COUNT_W-1:0] DIV_FIRST = DIV_LAST[COUNT_W-1:0];
  localparam [3:0] SHIFT = RBX_SCTC_FAR_SHIFT[3:0];
  localparam [SUM_W-1:0] STEP_MIN = {{(SUM_W - FRAC_W - 1) {1'b0}}, 1'b1, {FRAC_W{1'b0}}};
  localparam [SUM_W-1:0] STEP_MAX = {2'b00, {STEP_W{1'b1}}};
  localparam signed [Y_W-1:0] OUT_MAX = (1 <<< (W - 1)) - 1;
  localparam signed [Y_W-1:0] OUT_MIN = -(1 <<< (W - 1));

  // step division: 2^64 / (sym_freq x 2^(k+5)), one quotient bit a clock
  reg [31:0] far_word_q;
  reg [2:0] far_k_q;
  reg far_fresh_q;
  reg far_div_busy_q;
  reg [COUNT_W-1:0] far_div_count_q;
  reg [DIV_W-1:0] far_divisor_q;
  reg [DIV_W-1:0] far_rem_q;
  reg [STEP_W-1:0] far_quot_q;
  reg far_quot_over_q;
  reg [STEP_W-1:0] far_step_q;

  wire far_div_start = !far_div_busy_q && (!far_fresh_q || sym_freq != far_word_q || k != far_k_q);
  wire [REM_W-1:0] far_rem_shift = {far_rem_q, far_div_count_q == DIV_FIRST};
  wire [DIV_W-1:0] far_rem_less = far_rem_shift[DIV_W-1:0] - far_divisor_q;
  wire far_rem_ge = far_rem_shift >= {1'b0, far_divisor_q};
  wire [DIV_W-1:0] far_divisor = {{(DIV_W - 32) {1'b0}}, sym_freq} << ({1'b0, k} + SHIFT);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      far_word_q      <= 32'd0;
      far_k_q         <= 3'd0;
      far_fresh_q     <= 1'b0;
      far_div_busy_q  <= 1'b0;
      far_div_count_q <= {COUNT_W{1'b0}};
      far_divisor_q   <= {DIV_W{1'b0}};
      far_rem_q       <= {DIV_W{1'b0}};
      far_quot_q      <= {STEP_W{1'b0}};
      far_quot_over_q <= 1'b0;
      far_step_q      <= STEP_MIN[STEP_W-1:0];
    end else if (far_div_start) begin
      far_word_q      <= sym_freq;
      far_k_q         <= k;
      far_fresh_q     <= 1'b1;
      far_div_busy_q  <= 1'b1;
      far_div_count_q <= DIV_FIRST;
      far_divisor_q   <= far_divisor;
      far_rem_q       <= {DIV_W{1'b0}};
      far_quot_q      <= {STEP_W{1'b0}};
      far_quot_over_q <= 1'b0;
    end else if (far_div_busy_q) begin
      far_rem_q       <= far_rem_ge ? far_rem_less : far_rem_shift[DIV_W-1:0];
      far_quot_q      <= {far_quot_q[STEP_W-2:0], far_rem_ge};
      far_quot_over_q <= far_quot_over_q | far_quot_q[STEP_W-1];
      far_div_count_q <= far_div_count_q - 1'b1;
      if (far_div_count_q == {COUNT_W{1'b0}}) begin
        far_div_busy_q <= 1'b0;
      end
    end else if (far_fresh_q) begin
      far_step_q <= far_quot_over_q ? {STEP_W{1'b1}} : far_quot_q;
    end
  end

  // corrected step, held between one output a sample and the accumulator width
  wire signed [SUM_W-1:0] far_step_sum = $signed(
      {2'b00, far_step_q}
  ) + {{(SUM_W - CORR_W) {corr[CORR_W-1]}}, corr};
  wire far_step_low = far_step_sum < $signed(STEP_MIN);
  wire far_step_high = far_step_sum > $signed(STEP_MAX);
  wire [ACC_W-1:0] far_step_eff = far_step_low ? STEP_MIN[ACC_W-1:0] :
      far_step_high ? STEP_MAX[ACC_W-1:0] : far_step_sum[ACC_W-1:0];

  // symbol NCO: time of the next output from the third newest input
  reg [ACC_W-1:0] far_acc_q;
  reg [1:0] far_phase_q;
  reg far_due_s1;
  reg [MU_W-1:0] far_mu_s1;
  reg far_sym_s1;
  reg far_step_sat_q;

  wire far_due = far_acc_q[ACC_W-1:FRAC_W] == 2'd0;
  wire [ACC_W-1:0] far_acc_next = {2'b00, far_acc_q[FRAC_W-1:0]} + far_step_eff -
      STEP_MIN[ACC_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      far_acc_q      <= {2'b10, {FRAC_W{1'b0}}};
      far_phase_q    <= 2'd0;
      far_due_s1     <= 1'b0;
      far_mu_s1      <= {MU_W{1'b0}};
      far_sym_s1     <= 1'b0;
      far_step_sat_q <= 1'b0;
    end else begin
      far_due_s1     <= in_valid & far_due;
      far_step_sat_q <= in_valid & far_due & (far_step_low | far_step_high);
      if (in_valid) begin
        if (far_due) begin
          far_acc_q   <= far_acc_next;
          far_phase_q <= far_phase_q + 2'd1;
          far_mu_s1   <= far_acc_q[FRAC_W-1:FRAC_W-MU_W];
          far_sym_s1  <= far_phase_q == 2'd0;
        end else begin
          far_acc_q <= far_acc_q - STEP_MIN[ACC_W-1:0];
        end
      end
    end
  end

  // mu as an odd fraction of 2^(MU_W+1), half an LSB above the truncated phase
  wire signed [B_W-1:0] far_mu_odd = {1'b0, far_mu_s1, 1'b1};

  // output side pipeline, shared by the rails
  reg [MU_W-1:0] far_mu_s2;
  reg far_sym_s2;
  reg [MU_W-1:0] far_mu_s3;
  reg far_sym_s3;

  wire [1:0] far_second;
  wire [1:0] far_done;
  wire [2*W-1:0] far_result;
  wire [1:0] far_rail_sat;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      far_mu_s2  <= {MU_W{1'b0}};
      far_sym_s2 <= 1'b0;
      far_mu_s3  <= {MU_W{1'b0}};
      far_sym_s3 <= 1'b0;
    end else begin
      if (far_due_s1) begin
        far_mu_s2  <= far_mu_s1;
        far_sym_s2 <= far_sym_s1;
      end
      if (&far_second) begin
        far_mu_s3  <= far_mu_s2;
        far_sym_s3 <= far_sym_s2;
      end
    end
  end

  wire [2*W-1:0] far_in = {in_q, in_i};

  genvar rail;
  generate
    for (rail = 0; rail < 2; rail = rail + 1) begin : g_rail
      // delay line, newest sample in tap 0
      reg signed [W-1:0] far_line_q[0:3];
      integer n;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          for (n = 0; n < 4; n = n + 1) far_line_q[n] <= {W{1'b0}};
        end else if (in_valid) begin
          far_line_q[0] <= far_in[rail*W+:W];
          for (n = 1; n < 4; n = n + 1) far_line_q[n] <= far_line_q[n-1];
        end
      end

      // coefficients times two: c2 = x(-1) - x(0) - x(1) + x(2), c1 = -x(-1) - x(0) + 3 x(1) - x(2)
      wire signed [C1_W-1:0] far_p0 = {{3{far_line_q[3][W-1]}}, far_line_q[3]};
      wire signed [C1_W-1:0] far_p1 = {{3{far_line_q[2][W-1]}}, far_line_q[2]};
      wire signed [C1_W-1:0] far_p2 = {{3{far_line_q[1][W-1]}}, far_line_q[1]};
      wire signed [C1_W-1:0] far_p3 = {{3{far_line_q[0][W-1]}}, far_line_q[0]};
      wire signed [C1_W-1:0] far_c2 = far_p0 - far_p1 - far_p2 + far_p3;
      wire signed [C1_W-1:0] far_c1 = (far_p2 <<< 1) + far_p2 - far_p0 - far_p1 - far_p3;

      reg signed [C1_W-1:0] far_c1_s2;
      reg signed [W-1:0] far_x0_s2;
      reg signed [W-1:0] far_x0_s3;

      // one multiplier, first c2 mu, then (c2 mu + c1) mu
      reg [RBX_SCTC_FAR_MUL_STAGES-1:0] far_tag_q;
      wire far_mul_valid;
      wire signed [P_W-1:0] far_prod;
      wire far_first_done = far_mul_valid & !far_tag_q[RBX_SCTC_FAR_MUL_STAGES-1];

      // c2 mu in units of 2^-GUARD, rounded half to even
      wire far_mid_up = far_prod[MU_DROP-1] & ((|far_prod[MU_DROP-2:0]) | far_prod[MU_DROP]);
      wire signed [A_W-1:0] far_mid = far_prod[MU_DROP+A_W-1:MU_DROP] +
          {{(A_W - 1) {1'b0}}, far_mid_up};
      wire signed [A_W-1:0] far_horner = {
        {(A_W - C1_W - GUARD) {far_c1_s2[C1_W-1]}}, far_c1_s2, {GUARD{1'b0}}
      } + far_mid;

      wire far_mul_in_valid = far_due_s1 | far_first_done;
      wire signed [A_W-1:0] far_mul_a = far_first_done ? far_horner :
          {{(A_W - C2_W) {far_c2[C2_W-1]}}, far_c2[C2_W-1:0]};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          far_tag_q <= {RBX_SCTC_FAR_MUL_STAGES{1'b0}};
          far_c1_s2 <= {C1_W{1'b0}};
          far_x0_s2 <= {W{1'b0}};
          far_x0_s3 <= {W{1'b0}};
        end else begin
          far_tag_q <= {far_tag_q[RBX_SCTC_FAR_MUL_STAGES-2:0], far_first_done};
          if (far_due_s1) begin
            far_c1_s2 <= far_c1;
            far_x0_s2 <= far_line_q[2];
          end
          if (far_first_done) begin
            far_x0_s3 <= far_x0_s2;
          end
        end
      end

      rbx_mul #(
          .A_W(A_W),
          .B_W(B_W),
          .STAGES(RBX_SCTC_FAR_MUL_STAGES)
      ) u_mul (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(far_mul_in_valid),
          .a(far_mul_a),
          .b(far_mu_odd),
          .out_valid(far_mul_valid),
          .p(far_prod)
      );

      // x(0) plus the product, rounded half to even and saturated
      wire signed [Y_SUM_W-1:0] far_y_sum = {
        {(Y_SUM_W - W - Y_DROP) {far_x0_s3[W-1]}}, far_x0_s3, {Y_DROP{1'b0}}
      } + {far_prod[P_W-1], far_prod};
      wire far_y_up = far_y_sum[Y_DROP-1] & ((|far_y_sum[Y_DROP-2:0]) | far_y_sum[Y_DROP]);
      wire signed [Y_W-1:0] far_y = {far_y_sum[Y_SUM_W-1], far_y_sum[Y_SUM_W-1:Y_DROP]} +
          {{(Y_W - 1) {1'b0}}, far_y_up};
      wire far_high = far_y > OUT_MAX;
      wire far_low = far_y < OUT_MIN;

      assign far_result[rail*W+:W] = far_high ? OUT_MAX[W-1:0] :
          far_low ? OUT_MIN[W-1:0] : far_y[W-1:0];
      assign far_rail_sat[rail] = far_high | far_low;
      assign far_second[rail] = far_first_done;
      assign far_done[rail] = far_mul_valid & far_tag_q[RBX_SCTC_FAR_MUL_STAGES-1];
    end
  endgenerate

  // output register
  reg [2*W-1:0] far_out_q;
  reg far_out_valid_q;
  reg far_out_sat_q;
  reg far_out_sym_q;
  reg [MU_W-1:0] far_out_mu_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      far_out_q       <= {(2 * W) {1'b0}};
      far_out_valid_q <= 1'b0;
      far_out_sat_q   <= 1'b0;
      far_out_sym_q   <= 1'b0;
      far_out_mu_q    <= {MU_W{1'b0}};
    end else begin
      far_out_valid_q <= &far_done;
      far_out_sat_q   <= (&far_done) & (|far_rail_sat);
      if (&far_done) begin
        far_out_q     <= far_result;
        far_out_sym_q <= far_sym_s3;
        far_out_mu_q  <= far_mu_s3;
      end
    end
  end

  assign out_valid = far_out_valid_q;
  assign out_i = far_out_q[W-1:0];
  assign out_q = far_out_q[2*W-1:W];
  assign out_sym = far_out_sym_q;
  assign out_mu = far_out_mu_q;
  assign out_sat = far_out_sat_q;
  assign step_sat = far_step_sat_q;

endmodule
