// SRRC matched filter of the suppressed-carrier demodulator
//
// The filter keeps the last 50 interpolator samples of each rail and is computed only where the
// timing detector needs it, centred on a symbol instant and on the sample half a symbol after
// it. Each output takes 13 steps, in which two multipliers a rail work through the 25 symmetric
// pairs of the taps. A strobe may arrive during the steps, so reads are offset by the strobes seen
// since the start. The sum in units of 2^-12 is rounded half to even and saturated to the stream.
module rbx_sctc_mf (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        rolloff,
    input  wire        in_valid,
    input  wire [17:0] in_i,
    input  wire [17:0] in_q,
    input  wire        in_symbol,
    output wire        out_valid,
    output wire [17:0] out_i,
    output wire [17:0] out_q,
    output wire        out_symbol,
    output wire        out_sat
);

  // verilator lint_off UNUSEDPARAM
  // shared include, this module uses only some of its fields
  `include "rbx_sctc_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer W = RBX_SCTC_FILT_W;
  localparam integer HALF = RBX_SCTC_MF_HALF;
  localparam integer DEPTH = RBX_SCTC_MF_DEPTH;
  localparam integer STEPS = RBX_SCTC_MF_STEPS;
  localparam integer INDEX_W = RBX_SCTC_MF_INDEX_W;
  localparam integer COEF_W = RBX_SCTC_MF_COEF_W;
  localparam integer FRAC = RBX_SCTC_MF_COEF_FRAC;
  localparam integer MUL_STAGES = RBX_SCTC_MF_MUL_STAGES;
  localparam integer FLAG_W = HALF + RBX_SCTC_MF_MID;
  localparam integer TAP_W = 6;
  localparam integer PAIR_W = W + 1;
  localparam integer PROD_W = PAIR_W + COEF_W;
  localparam integer ACC_W = PROD_W + 1;
  localparam integer ROUND_W = ACC_W - FRAC + 1;
  localparam integer LAST_STEP = STEPS - 1;
  localparam integer FAR_TAP = 2 * HALF;
  localparam signed [ROUND_W-1:0] OUT_MAX = (1 <<< (W - 1)) - 1;
  localparam signed [ROUND_W-1:0] OUT_MIN = -(1 <<< (W - 1));

  // sample history, newest in entry 0
  reg signed [W-1:0] mf_line_i_q[0:DEPTH-1];
  reg signed [W-1:0] mf_line_q_q[0:DEPTH-1];
  reg [FLAG_W-1:0] mf_flag_q;
  integer n;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (n = 0; n < DEPTH; n = n + 1) begin
        mf_line_i_q[n] <= {W{1'b0}};
        mf_line_q_q[n] <= {W{1'b0}};
      end
      mf_flag_q <= {FLAG_W{1'b0}};
    end else if (in_valid) begin
      mf_line_i_q[0] <= in_i;
      mf_line_q_q[0] <= in_q;
      for (n = 1; n < DEPTH; n = n + 1) begin
        mf_line_i_q[n] <= mf_line_i_q[n-1];
        mf_line_q_q[n] <= mf_line_q_q[n-1];
      end
      mf_flag_q <= {mf_flag_q[FLAG_W-2:0], in_symbol};
    end
  end

  // Start when the strobe moves a symbol instant, or the sample two after one, into the centre.
  // A start that falls while the steps still run is dropped.
  wire mf_at_symbol = mf_flag_q[HALF-1];
  wire mf_at_mid = mf_flag_q[FLAG_W-1];
  reg mf_busy_q;
  reg [INDEX_W-1:0] mf_step_q;
  reg mf_offset_q;
  reg mf_kind_q;
  reg mf_rolloff_q;
  wire mf_start = in_valid & (mf_at_symbol | mf_at_mid) & ~mf_busy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_busy_q    <= 1'b0;
      mf_step_q    <= {INDEX_W{1'b0}};
      mf_offset_q  <= 1'b0;
      mf_kind_q    <= 1'b0;
      mf_rolloff_q <= 1'b0;
    end else if (mf_start) begin
      mf_busy_q    <= 1'b1;
      mf_step_q    <= {INDEX_W{1'b0}};
      mf_offset_q  <= 1'b0;
      mf_kind_q    <= mf_at_symbol;
      mf_rolloff_q <= rolloff;
    end else if (mf_busy_q) begin
      mf_step_q <= mf_step_q + 1'b1;
      if (mf_step_q == LAST_STEP[INDEX_W-1:0]) begin
        mf_busy_q <= 1'b0;
      end
      if (in_valid) begin
        mf_offset_q <= 1'b1;
      end
    end
  end

  // pair and coefficient indices of the two multipliers
  wire [INDEX_W-1:0] mf_pair_a = mf_step_q;
  wire [INDEX_W-1:0] mf_pair_b = mf_step_q + STEPS[INDEX_W-1:0];
  wire [TAP_W-1:0] mf_near_a = {1'b0, mf_pair_a} + {{(TAP_W - 1) {1'b0}}, mf_offset_q};
  wire [TAP_W-1:0] mf_far_a = FAR_TAP[TAP_W-1:0] - {1'b0, mf_pair_a} + {{(TAP_W - 1) {1'b0}}, mf_offset_q};
  wire [TAP_W-1:0] mf_near_b = {1'b0, mf_pair_b} + {{(TAP_W - 1) {1'b0}}, mf_offset_q};
  wire [TAP_W-1:0] mf_far_b = FAR_TAP[TAP_W-1:0] - {1'b0, mf_pair_b} + {{(TAP_W - 1) {1'b0}}, mf_offset_q};
  wire mf_single_b = mf_pair_b == HALF[INDEX_W-1:0];

  wire signed [COEF_W-1:0] mf_coef_a;
  wire signed [COEF_W-1:0] mf_coef_b;

  rbx_sctc_srrc_rom u_rom_a (
      .rolloff(mf_rolloff_q),
      .index(mf_pair_a),
      .coef(mf_coef_a)
  );

  rbx_sctc_srrc_rom u_rom_b (
      .rolloff(mf_rolloff_q),
      .index(mf_pair_b),
      .coef(mf_coef_b)
  );

  // pre-added pairs, the centre tap alone
  reg signed [PAIR_W-1:0] mf_pair_a_i_s1;
  reg signed [PAIR_W-1:0] mf_pair_a_q_s1;
  reg signed [PAIR_W-1:0] mf_pair_b_i_s1;
  reg signed [PAIR_W-1:0] mf_pair_b_q_s1;
  reg signed [COEF_W-1:0] mf_coef_a_s1;
  reg signed [COEF_W-1:0] mf_coef_b_s1;
  reg mf_issue_s1;
  reg mf_first_s1;
  reg mf_last_s1;
  reg mf_kind_s1;

  wire signed [W-1:0] mf_far_b_i = mf_single_b ? {W{1'b0}} : mf_line_i_q[mf_far_b];
  wire signed [W-1:0] mf_far_b_q = mf_single_b ? {W{1'b0}} : mf_line_q_q[mf_far_b];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_pair_a_i_s1 <= {PAIR_W{1'b0}};
      mf_pair_a_q_s1 <= {PAIR_W{1'b0}};
      mf_pair_b_i_s1 <= {PAIR_W{1'b0}};
      mf_pair_b_q_s1 <= {PAIR_W{1'b0}};
      mf_coef_a_s1   <= {COEF_W{1'b0}};
      mf_coef_b_s1   <= {COEF_W{1'b0}};
      mf_issue_s1    <= 1'b0;
      mf_first_s1    <= 1'b0;
      mf_last_s1     <= 1'b0;
      mf_kind_s1     <= 1'b0;
    end else begin
      mf_issue_s1 <= mf_busy_q;
      mf_first_s1 <= mf_busy_q & (mf_step_q == {INDEX_W{1'b0}});
      mf_last_s1  <= mf_busy_q & (mf_step_q == LAST_STEP[INDEX_W-1:0]);
      mf_kind_s1  <= mf_kind_q;
      if (mf_busy_q) begin
        mf_pair_a_i_s1 <= {mf_line_i_q[mf_near_a][W-1], mf_line_i_q[mf_near_a]} +
            {mf_line_i_q[mf_far_a][W-1], mf_line_i_q[mf_far_a]};
        mf_pair_a_q_s1 <= {mf_line_q_q[mf_near_a][W-1], mf_line_q_q[mf_near_a]} +
            {mf_line_q_q[mf_far_a][W-1], mf_line_q_q[mf_far_a]};
        mf_pair_b_i_s1 <= {mf_line_i_q[mf_near_b][W-1], mf_line_i_q[mf_near_b]} +
            {mf_far_b_i[W-1], mf_far_b_i};
        mf_pair_b_q_s1 <= {mf_line_q_q[mf_near_b][W-1], mf_line_q_q[mf_near_b]} +
            {mf_far_b_q[W-1], mf_far_b_q};
        mf_coef_a_s1 <= mf_coef_a;
        mf_coef_b_s1 <= mf_coef_b;
      end
    end
  end

  // shared multipliers
  wire mf_prod_valid_a_i;
  wire mf_prod_valid_a_q;
  wire mf_prod_valid_b_i;
  wire mf_prod_valid_b_q;
  wire signed [PROD_W-1:0] mf_prod_a_i;
  wire signed [PROD_W-1:0] mf_prod_a_q;
  wire signed [PROD_W-1:0] mf_prod_b_i;
  wire signed [PROD_W-1:0] mf_prod_b_q;

  rbx_mul #(
      .A_W(PAIR_W),
      .B_W(COEF_W),
      .STAGES(MUL_STAGES)
  ) u_mul_a_i (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(mf_issue_s1),
      .a(mf_pair_a_i_s1),
      .b(mf_coef_a_s1),
      .out_valid(mf_prod_valid_a_i),
      .p(mf_prod_a_i)
  );

  rbx_mul #(
      .A_W(PAIR_W),
      .B_W(COEF_W),
      .STAGES(MUL_STAGES)
  ) u_mul_a_q (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(mf_issue_s1),
      .a(mf_pair_a_q_s1),
      .b(mf_coef_a_s1),
      .out_valid(mf_prod_valid_a_q),
      .p(mf_prod_a_q)
  );

  rbx_mul #(
      .A_W(PAIR_W),
      .B_W(COEF_W),
      .STAGES(MUL_STAGES)
  ) u_mul_b_i (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(mf_issue_s1),
      .a(mf_pair_b_i_s1),
      .b(mf_coef_b_s1),
      .out_valid(mf_prod_valid_b_i),
      .p(mf_prod_b_i)
  );

  rbx_mul #(
      .A_W(PAIR_W),
      .B_W(COEF_W),
      .STAGES(MUL_STAGES)
  ) u_mul_b_q (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(mf_issue_s1),
      .a(mf_pair_b_q_s1),
      .b(mf_coef_b_s1),
      .out_valid(mf_prod_valid_b_q),
      .p(mf_prod_b_q)
  );

  wire mf_prod_valid = mf_prod_valid_a_i & mf_prod_valid_a_q & mf_prod_valid_b_i &
      mf_prod_valid_b_q;

  // step markers alongside the products
  reg [MUL_STAGES-1:0] mf_first_q;
  reg [MUL_STAGES-1:0] mf_last_q;
  reg [MUL_STAGES-1:0] mf_kind_pipe_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_first_q     <= {MUL_STAGES{1'b0}};
      mf_last_q      <= {MUL_STAGES{1'b0}};
      mf_kind_pipe_q <= {MUL_STAGES{1'b0}};
    end else begin
      mf_first_q     <= {mf_first_q[MUL_STAGES-2:0], mf_first_s1};
      mf_last_q      <= {mf_last_q[MUL_STAGES-2:0], mf_last_s1};
      mf_kind_pipe_q <= {mf_kind_pipe_q[MUL_STAGES-2:0], mf_kind_s1};
    end
  end

  // accumulate
  reg signed [ACC_W-1:0] mf_acc_i_q;
  reg signed [ACC_W-1:0] mf_acc_q_q;
  reg mf_done_q;
  reg mf_done_kind_q;
  wire signed [ACC_W-1:0] mf_base_i = mf_first_q[MUL_STAGES-1] ? {ACC_W{1'b0}} : mf_acc_i_q;
  wire signed [ACC_W-1:0] mf_base_q = mf_first_q[MUL_STAGES-1] ? {ACC_W{1'b0}} : mf_acc_q_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_acc_i_q     <= {ACC_W{1'b0}};
      mf_acc_q_q     <= {ACC_W{1'b0}};
      mf_done_q      <= 1'b0;
      mf_done_kind_q <= 1'b0;
    end else begin
      mf_done_q <= mf_prod_valid & mf_last_q[MUL_STAGES-1];
      if (mf_prod_valid) begin
        mf_acc_i_q <= mf_base_i + {mf_prod_a_i[PROD_W-1], mf_prod_a_i} +
            {mf_prod_b_i[PROD_W-1], mf_prod_b_i};
        mf_acc_q_q <= mf_base_q + {mf_prod_a_q[PROD_W-1], mf_prod_a_q} +
            {mf_prod_b_q[PROD_W-1], mf_prod_b_q};
        mf_done_kind_q <= mf_kind_pipe_q[MUL_STAGES-1];
      end
    end
  end

  // round half to even, saturate
  wire mf_up_i = mf_acc_i_q[FRAC-1] & ((|mf_acc_i_q[FRAC-2:0]) | mf_acc_i_q[FRAC]);
  wire mf_up_q = mf_acc_q_q[FRAC-1] & ((|mf_acc_q_q[FRAC-2:0]) | mf_acc_q_q[FRAC]);
  wire signed [ROUND_W-1:0] mf_round_i = {mf_acc_i_q[ACC_W-1], mf_acc_i_q[ACC_W-1:FRAC]} +
      {{(ROUND_W - 1) {1'b0}}, mf_up_i};
  wire signed [ROUND_W-1:0] mf_round_q = {mf_acc_q_q[ACC_W-1], mf_acc_q_q[ACC_W-1:FRAC]} +
      {{(ROUND_W - 1) {1'b0}}, mf_up_q};
  wire mf_high_i = mf_round_i > OUT_MAX;
  wire mf_low_i = mf_round_i < OUT_MIN;
  wire mf_high_q = mf_round_q > OUT_MAX;
  wire mf_low_q = mf_round_q < OUT_MIN;
  wire [W-1:0] mf_result_i = mf_high_i ? OUT_MAX[W-1:0] :
      mf_low_i ? OUT_MIN[W-1:0] : mf_round_i[W-1:0];
  wire [W-1:0] mf_result_q = mf_high_q ? OUT_MAX[W-1:0] :
      mf_low_q ? OUT_MIN[W-1:0] : mf_round_q[W-1:0];

  // output register
  reg [W-1:0] mf_out_i_q;
  reg [W-1:0] mf_out_q_q;
  reg mf_out_valid_q;
  reg mf_out_symbol_q;
  reg mf_out_sat_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_out_i_q      <= {W{1'b0}};
      mf_out_q_q      <= {W{1'b0}};
      mf_out_valid_q  <= 1'b0;
      mf_out_symbol_q <= 1'b0;
      mf_out_sat_q    <= 1'b0;
    end else begin
      mf_out_valid_q <= mf_done_q;
      mf_out_sat_q   <= mf_done_q & (mf_high_i | mf_low_i | mf_high_q | mf_low_q);
      if (mf_done_q) begin
        mf_out_i_q      <= mf_result_i;
        mf_out_q_q      <= mf_result_q;
        mf_out_symbol_q <= mf_done_kind_q;
      end
    end
  end

  assign out_valid = mf_out_valid_q;
  assign out_i = mf_out_i_q;
  assign out_q = mf_out_q_q;
  assign out_symbol = mf_out_symbol_q;
  assign out_sat = mf_out_sat_q;

endmodule
