// Symbol lock, amplitude and Eb/N0 of the suppressed-carrier demodulator
//
// Each symbol-instant output runs a fixed schedule of about 30 clocks on one shared multiplier:
// the squares of I and Q, the fourth-power terms for QPSK, and at the end of a window the
// coherence test, the amplitude floor against the window's input power and S1^2 for the Eb/N0
// estimate. The amplitude estimate follows the rail magnitude, and the soft bits are divided by it
// in rbx_sctc_softbit. Lock and loss follow runs of passing and failing windows as in the
// telecommand demodulator, and the Eb/N0 word is its difference of base-2 logs.
module rbx_sctc_lock (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        enable,
    input  wire        restart,
    input  wire        qpsk,
    input  wire        in_valid,
    input  wire [17:0] in_i,
    input  wire [17:0] in_q,
    input  wire        in_symbol,
    input  wire        agc_valid,
    input  wire [15:0] agc_i,
    input  wire [15:0] agc_q,
    input  wire [15:0] lock_thr,
    input  wire [ 3:0] lock_win,
    input  wire [ 3:0] ebn0_win,
    input  wire [ 7:0] lock_cnt,
    input  wire [ 7:0] loss_cnt,
    input  wire [ 3:0] amp_shift,
    input  wire [15:0] lock_floor,
    input  wire [23:0] amp_floor,
    output wire        sym_lock,
    output wire        pass,
    output wire        evt_lock,
    output wire        evt_loss,
    output wire        evt_sat,
    output wire [ 7:0] pass_run,
    output wire [ 7:0] fail_run,
    output wire [31:0] lock_metric,
    output wire [23:0] amplitude,
    output wire [15:0] ebn0,
    output wire        ebn0_valid,
    output wire [31:0] symbols,
    output wire [31:0] bits,
    output wire        soft_valid,
    output wire [ 5:0] soft_bit
);

  // verilator lint_off UNUSEDPARAM
  // shared include, this module uses only some of its fields
  `include "rbx_sctc_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer W = RBX_SCTC_FILT_W;
  localparam integer AW = RBX_SCTC_AMP_W;
  localparam integer LW = RBX_SCTC_LOCK_SUM_W;
  localparam integer PW = RBX_SCTC_POWER_SUM_W;
  localparam integer MW = RBX_SCTC_LOCK_MUL_W;
  localparam integer MP = 2 * MW;
  localparam integer S1W = RBX_SCTC_S1_W;
  localparam integer S2W = RBX_SCTC_S2_W;
  localparam integer XW = RBX_SCTC_EBN0_X_W;
  localparam integer SQ_W = 2 * W;
  localparam integer QW = SQ_W + 1 - RBX_SCTC_QUAD_DROP;
  localparam integer MEAN_W = MW - 1;
  localparam integer METRIC_W = 16;
  localparam integer RW = LW + 4;
  localparam [4:0] LAST_STEP = RBX_SCTC_LOCK_STEPS[4:0] - 5'd1;

  // Round half to even by a variable shift. The value is taken as signed, so unsigned callers
  // pass a spare top bit.
  function [RW-1:0] round_even;
    input [RW-1:0] value;
    input [5:0] shift;
    reg [RW-1:0] quo;
    reg [RW-1:0] below;
    reg half;
    reg rest;
    begin
      quo = $unsigned($signed(value) >>> shift);
      if (shift == 6'd0) begin
        round_even = value;
      end else begin
        below = value & (({{(RW - 1) {1'b0}}, 1'b1} << shift) - 1'b1);
        half = |(value & ({{(RW - 1) {1'b0}}, 1'b1} << (shift - 6'd1)));
        rest = |(below & (({{(RW - 1) {1'b0}}, 1'b1} << (shift - 6'd1)) - 1'b1));
        round_even = quo + {{(RW - 1) {1'b0}}, half & (rest | quo[0])};
      end
    end
  endfunction

  // window lengths
  wire [3:0] lock_w = (lock_win < RBX_SCTC_LOCK_WIN_MIN[3:0]) ? RBX_SCTC_LOCK_WIN_MIN[3:0] :
      (lock_win > RBX_SCTC_LOCK_WIN_MAX[3:0]) ? RBX_SCTC_LOCK_WIN_MAX[3:0] : lock_win;
  wire [3:0] ebn0_w = (ebn0_win < RBX_SCTC_EBN0_WIN_MIN[3:0]) ? RBX_SCTC_EBN0_WIN_MIN[3:0] :
      (ebn0_win > RBX_SCTC_EBN0_WIN_MAX[3:0]) ? RBX_SCTC_EBN0_WIN_MAX[3:0] : ebn0_win;
  wire [12:0] lock_last = (13'd1 << lock_w) - 13'd1;
  wire [13:0] ebn0_len = 14'd1 << ebn0_w;

  // symbol capture and schedule
  wire lock_start = enable & ~restart & in_valid & in_symbol;
  reg [4:0] lock_step_q;
  reg signed [W-1:0] lock_i_q;
  reg signed [W-1:0] lock_q_q;
  reg lock_qpsk_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_step_q <= 5'd0;
      lock_i_q    <= {W{1'b0}};
      lock_q_q    <= {W{1'b0}};
      lock_qpsk_q <= 1'b0;
    end else if (!enable || restart) begin
      lock_step_q <= 5'd0;
    end else if (lock_start && lock_step_q == 5'd0) begin
      lock_step_q <= 5'd1;
      lock_i_q    <= in_i;
      lock_q_q    <= in_q;
      lock_qpsk_q <= qpsk;
    end else if (lock_step_q != 5'd0) begin
      lock_step_q <= (lock_step_q == LAST_STEP) ? 5'd0 : lock_step_q + 5'd1;
    end
  end

  wire [W:0] lock_abs_i = lock_i_q[W-1] ? -{lock_i_q[W-1], lock_i_q} : {1'b0, lock_i_q};
  wire [W:0] lock_abs_q = lock_q_q[W-1] ? -{lock_q_q[W-1], lock_q_q} : {1'b0, lock_q_q};

  // amplitude estimate, loaded from the first symbol after an enable or a restart
  reg [AW-1:0] amp_q;
  reg amp_load_q;
  reg signed [AW:0] amp_diff_q;
  wire [AW-1:0] amp_in = lock_qpsk_q ?
      {lock_abs_i[AW-RBX_SCTC_AMP_UP:0], {(RBX_SCTC_AMP_UP - 1) {1'b0}}} +
      {lock_abs_q[AW-RBX_SCTC_AMP_UP:0], {(RBX_SCTC_AMP_UP - 1) {1'b0}}} :
      {lock_abs_i[AW-RBX_SCTC_AMP_UP-1:0], {RBX_SCTC_AMP_UP{1'b0}}};
  // verilator lint_off UNUSEDSIGNAL
  // the rounded step and the rounded fourth-power terms fit their words
  wire [RW-1:0] amp_step = round_even(
      {{(RW - AW - 1) {amp_diff_q[AW]}}, amp_diff_q}, {2'b00, amp_shift}
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      amp_q      <= {AW{1'b0}};
      amp_load_q <= 1'b1;
      amp_diff_q <= {(AW + 1) {1'b0}};
    end else if (!enable || restart) begin
      amp_load_q <= 1'b1;
      if (!enable) amp_q <= {AW{1'b0}};
    end else if (lock_step_q == 5'd1) begin
      amp_diff_q <= $signed({1'b0, amp_in}) - $signed({1'b0, amp_q});
      if (amp_load_q) begin
        amp_q      <= amp_in;
        amp_load_q <= 1'b0;
        amp_diff_q <= {(AW + 1) {1'b0}};
      end
    end else if (lock_step_q == 5'd2) begin
      amp_q <= amp_q + amp_step[AW-1:0];
    end
  end

  // shared multiplier
  reg signed [MW-1:0] lock_mul_a;
  reg signed [MW-1:0] lock_mul_b;
  wire signed [MP-1:0] lock_mul_p;

  // squares, then s = I^2 + Q^2 and u = I^2 - Q^2
  reg [SQ_W-1:0] lock_isq_q;
  reg [SQ_W:0] lock_s_q;
  reg signed [SQ_W:0] lock_u_q;
  reg [QW-1:0] quad_s_q;
  reg signed [QW-1:0] quad_u_q;
  reg [2*QW-1:0] quad_s2_q;
  wire [RW-1:0] quad_s_round = round_even(
      {{(RW - SQ_W - 1) {1'b0}}, lock_s_q}, RBX_SCTC_QUAD_DROP[5:0]
  );
  wire [RW-1:0] quad_u_round = round_even(
      {{(RW - SQ_W - 1) {lock_u_q[SQ_W]}}, lock_u_q}, RBX_SCTC_QUAD_DROP[5:0]
  );
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_isq_q <= {SQ_W{1'b0}};
      lock_s_q   <= {(SQ_W + 1) {1'b0}};
      lock_u_q   <= {(SQ_W + 1) {1'b0}};
      quad_s_q   <= {QW{1'b0}};
      quad_u_q   <= {QW{1'b0}};
      quad_s2_q  <= {(2 * QW) {1'b0}};
    end else begin
      if (lock_step_q == 5'd5) lock_isq_q <= lock_mul_p[SQ_W-1:0];
      if (lock_step_q == 5'd6) begin
        lock_s_q <= {1'b0, lock_isq_q} + {1'b0, lock_mul_p[SQ_W-1:0]};
        lock_u_q <= $signed({1'b0, lock_isq_q}) - $signed({1'b0, lock_mul_p[SQ_W-1:0]});
      end
      if (lock_step_q == 5'd7) begin
        quad_s_q <= quad_s_round[QW-1:0];
        quad_u_q <= quad_u_round[QW-1:0];
      end
      if (lock_step_q == 5'd12) quad_s2_q <= lock_mul_p[2*QW-1:0];
    end
  end

  // window sums: coherence sides, S1 and S2, and the input power
  reg [12:0] lock_count_q;
  reg [13:0] ebn0_count_q;
  reg signed [LW-1:0] lock_lhs_q;
  reg [LW-1:0] lock_rhs_q;
  reg [S1W-1:0] ebn0_s1_q;
  reg [S2W-1:0] ebn0_s2_q;
  reg [PW-1:0] power_q;
  reg signed [LW-1:0] lock_lhs_done_q;
  reg [LW-1:0] lock_rhs_done_q;
  reg [PW-1:0] power_done_q;
  reg [3:0] lock_w_done_q;
  reg [S1W-1:0] ebn0_s1_done_q;
  reg [S2W-1:0] ebn0_s2_done_q;
  reg [3:0] ebn0_w_done_q;
  reg lock_end_q;
  reg ebn0_end_q;
  reg power_sat_q;

  wire lock_close = (lock_step_q == 5'd14) && (lock_count_q >= lock_last);
  wire [13:0] ebn0_bits_next = ebn0_count_q + (lock_qpsk_q ? 14'd2 : 14'd1);
  wire ebn0_close = (lock_step_q == 5'd14) && (ebn0_bits_next >= ebn0_len);

  // the power of each AGC sample, i^2 then q^2 on a small multiplier of its own
  reg pwr_second_q;
  reg signed [15:0] pwr_q_q;
  reg [2:0] pwr_tag_q;
  reg [31:0] pwr_isq_q;
  wire pwr_out_valid;
  wire signed [31:0] pwr_p;
  wire pwr_first = enable & agc_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwr_second_q <= 1'b0;
      pwr_q_q      <= 16'sd0;
      pwr_tag_q    <= 3'd0;
      pwr_isq_q    <= 32'd0;
    end else begin
      pwr_second_q <= pwr_first;
      if (pwr_first) pwr_q_q <= agc_q;
      pwr_tag_q <= {pwr_tag_q[1:0], pwr_second_q};
      if (pwr_out_valid && !pwr_tag_q[2]) pwr_isq_q <= pwr_p;
    end
  end

  rbx_mul #(
      .A_W   (16),
      .B_W   (16),
      .STAGES(3)
  ) u_power (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pwr_first | pwr_second_q),
      .a        (pwr_second_q ? pwr_q_q : agc_i),
      .b        (pwr_second_q ? pwr_q_q : agc_i),
      .out_valid(pwr_out_valid),
      .p        (pwr_p)
  );

  // verilator lint_off UNUSEDSIGNAL
  // a square sum below 2^31 leaves 24 bits after the drop
  wire [RW-1:0] power_term = round_even(
      {{(RW - 33) {1'b0}}, {1'b0, pwr_isq_q} + {1'b0, pwr_p}}, RBX_SCTC_POWER_DROP[5:0]
  );
  // verilator lint_on UNUSEDSIGNAL
  wire power_take = enable & pwr_out_valid & pwr_tag_q[2];
  wire [PW:0] power_sum = {1'b0, power_q} + {{(PW - 23) {1'b0}}, power_term[23:0]};
  wire [PW-1:0] power_next = !power_take ? power_q : power_sum[PW] ? {PW{1'b1}} : power_sum[PW-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_q      <= {PW{1'b0}};
      power_done_q <= {PW{1'b0}};
      power_sat_q  <= 1'b0;
    end else begin
      power_sat_q <= power_take & power_sum[PW];
      if (!enable || restart) begin
        power_q <= {PW{1'b0}};
      end else if (lock_close) begin
        power_q      <= {PW{1'b0}};
        power_done_q <= power_next;
      end else begin
        power_q <= power_next;
      end
    end
  end

  wire [S1W-1:0] ebn0_s1_add = lock_qpsk_q ?
      {{(S1W - W - 1) {1'b0}}, lock_abs_i} + {{(S1W - W - 1) {1'b0}}, lock_abs_q} :
      {{(S1W - W - 1) {1'b0}}, lock_abs_i};
  wire signed [LW-1:0] quad_lhs_add = $signed(
      {{(LW - 2 * QW) {1'b0}}, quad_s2_q}
  ) - $signed(
      {{(LW - 2 * QW - 1) {1'b0}}, lock_mul_p[2*QW-1:0], 1'b0}
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_count_q    <= 13'd0;
      ebn0_count_q    <= 14'd0;
      lock_lhs_q      <= {LW{1'b0}};
      lock_rhs_q      <= {LW{1'b0}};
      ebn0_s1_q       <= {S1W{1'b0}};
      ebn0_s2_q       <= {S2W{1'b0}};
      lock_lhs_done_q <= {LW{1'b0}};
      lock_rhs_done_q <= {LW{1'b0}};
      lock_w_done_q   <= 4'd0;
      ebn0_s1_done_q  <= {S1W{1'b0}};
      ebn0_s2_done_q  <= {S2W{1'b0}};
      ebn0_w_done_q   <= 4'd0;
      lock_end_q      <= 1'b0;
      ebn0_end_q      <= 1'b0;
    end else if (!enable || restart) begin
      lock_count_q <= 13'd0;
      ebn0_count_q <= 14'd0;
      lock_lhs_q   <= {LW{1'b0}};
      lock_rhs_q   <= {LW{1'b0}};
      ebn0_s1_q    <= {S1W{1'b0}};
      ebn0_s2_q    <= {S2W{1'b0}};
      lock_end_q   <= 1'b0;
      ebn0_end_q   <= 1'b0;
    end else begin
      case (lock_step_q)
        5'd1: ebn0_s1_q <= ebn0_s1_q + ebn0_s1_add;
        5'd5: ebn0_s2_q <= ebn0_s2_q + {{(S2W - SQ_W) {1'b0}}, lock_mul_p[SQ_W-1:0]};
        5'd6:
        if (lock_qpsk_q) ebn0_s2_q <= ebn0_s2_q + {{(S2W - SQ_W) {1'b0}}, lock_mul_p[SQ_W-1:0]};
        5'd7:
        if (!lock_qpsk_q) begin
          lock_lhs_q <= lock_lhs_q + {{(LW - SQ_W - 1) {lock_u_q[SQ_W]}}, lock_u_q};
          lock_rhs_q <= lock_rhs_q + {{(LW - SQ_W - 1) {1'b0}}, lock_s_q};
        end
        5'd13:
        if (lock_qpsk_q) begin
          lock_lhs_q <= lock_lhs_q + quad_lhs_add;
          lock_rhs_q <= lock_rhs_q + {{(LW - 2 * QW) {1'b0}}, quad_s2_q};
        end
        5'd14: begin
          lock_end_q <= lock_close;
          ebn0_end_q <= ebn0_close;
          if (lock_close) begin
            lock_count_q    <= 13'd0;
            lock_lhs_q      <= {LW{1'b0}};
            lock_rhs_q      <= {LW{1'b0}};
            lock_lhs_done_q <= lock_lhs_q;
            lock_rhs_done_q <= lock_rhs_q;
            lock_w_done_q   <= lock_w;
          end else begin
            lock_count_q <= lock_count_q + 13'd1;
          end
          if (ebn0_close) begin
            ebn0_count_q   <= 14'd0;
            ebn0_s1_q      <= {S1W{1'b0}};
            ebn0_s2_q      <= {S2W{1'b0}};
            ebn0_s1_done_q <= ebn0_s1_q;
            ebn0_s2_done_q <= ebn0_s2_q;
            ebn0_w_done_q  <= ebn0_w;
          end else begin
            ebn0_count_q <= ebn0_bits_next;
          end
        end
        default: ;
      endcase
    end
  end

  // Window means for the tests: both sides by 2^(w+5), the power by 2^w, each rounded half to even
  // and the power limited to the multiplier's operand.
  reg signed [MEAN_W-1:0] lock_lhs_m_q;
  reg [MEAN_W-1:0] lock_rhs_m_q;
  reg [MEAN_W-1:0] power_m_q;
  wire [5:0] lock_mean_shift = {2'b00, lock_w_done_q} + RBX_SCTC_MEAN_DROP[5:0];
  // verilator lint_off UNUSEDSIGNAL
  // the means fit their width, which the ranges in the numerics section show
  wire [RW-1:0] lock_lhs_mean = round_even(
      {{(RW - LW) {lock_lhs_done_q[LW-1]}}, lock_lhs_done_q}, lock_mean_shift
  );
  wire [RW-1:0] lock_rhs_mean = round_even({{(RW - LW) {1'b0}}, lock_rhs_done_q}, lock_mean_shift);
  wire [RW-1:0] power_mean = round_even({{(RW - PW) {1'b0}}, power_done_q}, {2'b00, lock_w_done_q});
  // verilator lint_on UNUSEDSIGNAL
  wire power_mean_big = |power_mean[RW-1:MEAN_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_lhs_m_q <= {MEAN_W{1'b0}};
      lock_rhs_m_q <= {MEAN_W{1'b0}};
      power_m_q    <= {MEAN_W{1'b0}};
    end else if (lock_step_q == 5'd15 && lock_end_q) begin
      lock_lhs_m_q <= lock_lhs_mean[MEAN_W-1:0];
      lock_rhs_m_q <= lock_rhs_mean[MEAN_W-1:0];
      power_m_q    <= power_mean_big ? {MEAN_W{1'b1}} : power_mean[MEAN_W-1:0];
    end
  end

  always @(*) begin
    lock_mul_a = {MW{1'b0}};
    lock_mul_b = {MW{1'b0}};
    case (lock_step_q)
      5'd1: begin
        lock_mul_a = {{(MW - W) {lock_i_q[W-1]}}, lock_i_q};
        lock_mul_b = {{(MW - W) {lock_i_q[W-1]}}, lock_i_q};
      end
      5'd2: begin
        lock_mul_a = {{(MW - W) {lock_q_q[W-1]}}, lock_q_q};
        lock_mul_b = {{(MW - W) {lock_q_q[W-1]}}, lock_q_q};
      end
      5'd8: begin
        lock_mul_a = {{(MW - QW) {1'b0}}, quad_s_q};
        lock_mul_b = {{(MW - QW) {1'b0}}, quad_s_q};
      end
      5'd9: begin
        lock_mul_a = {{(MW - QW) {quad_u_q[QW-1]}}, quad_u_q};
        lock_mul_b = {{(MW - QW) {quad_u_q[QW-1]}}, quad_u_q};
      end
      5'd16: begin
        lock_mul_a = {{(MW - 16) {1'b0}}, lock_thr};
        lock_mul_b = {1'b0, lock_rhs_m_q};
      end
      5'd17: begin
        lock_mul_a = {{(MW - AW) {1'b0}}, amp_q};
        lock_mul_b = {{(MW - AW) {1'b0}}, amp_q};
      end
      5'd18: begin
        lock_mul_a = {{(MW - 16) {1'b0}}, lock_floor};
        lock_mul_b = {1'b0, power_m_q};
      end
      5'd24: begin
        lock_mul_a = {{(MW - S1W) {1'b0}}, ebn0_s1_done_q};
        lock_mul_b = {{(MW - S1W) {1'b0}}, ebn0_s1_done_q};
      end
      default: ;
    endcase
  end

  rbx_mul #(
      .A_W   (MW),
      .B_W   (MW),
      .STAGES(4)
  ) u_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b0),
      .a        (lock_mul_a),
      .b        (lock_mul_b),
      // verilator lint_off PINCONNECTEMPTY
      .out_valid(),
      // verilator lint_on PINCONNECTEMPTY
      .p        (lock_mul_p)
  );

  // Tests: coherence at step 20, the floor R A^2 > FLOOR P 2^16 at steps 21 and 22
  reg lock_coh_q;
  reg lock_floor_q;
  reg [2*AW:0] amp_sq_q;
  wire signed [MP-1:0] lock_lhs_scaled = {
    {(MP - MEAN_W - 16) {lock_lhs_m_q[MEAN_W-1]}}, lock_lhs_m_q, 16'd0
  };
  wire [MP+15:0] floor_rhs = {lock_mul_p, 16'd0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_coh_q   <= 1'b0;
      lock_floor_q <= 1'b0;
      amp_sq_q     <= {(2 * AW + 1) {1'b0}};
    end else begin
      if (lock_step_q == 5'd20) lock_coh_q <= (lock_lhs_scaled >= lock_mul_p);
      if (lock_step_q == 5'd21) begin
        amp_sq_q <= lock_qpsk_q ? {lock_mul_p[2*AW-1:0], 1'b0} : {1'b0, lock_mul_p[2*AW-1:0]};
      end
      if (lock_step_q == 5'd22) begin
        lock_floor_q <= (lock_floor == 16'd0) ||
            ({{(MP + 16 - 2 * AW - 1) {1'b0}}, amp_sq_q} > floor_rhs);
      end
    end
  end

  // Lock metric: both sides shifted together until the right side is below 2^14
  function [5:0] metric_shift;
    input [MEAN_W-1:0] value;
    integer k;
    begin
      metric_shift = 6'd0;
      for (k = 14; k < MEAN_W; k = k + 1) begin
        if (value[k]) metric_shift = k[5:0] - 6'd13;
      end
    end
  endfunction

  wire [5:0] lock_metric_shift = metric_shift(lock_rhs_m_q);
  // verilator lint_off UNUSEDSIGNAL
  // both scaled sides fit 16 bits
  wire [RW-1:0] lock_metric_lhs = round_even(
      {{(RW - MEAN_W) {lock_lhs_m_q[MEAN_W-1]}}, lock_lhs_m_q}, lock_metric_shift
  );
  wire [RW-1:0] lock_metric_rhs = round_even(
      {{(RW - MEAN_W) {1'b0}}, lock_rhs_m_q}, lock_metric_shift
  );
  // verilator lint_on UNUSEDSIGNAL

  // decision at step 23
  reg lock_q;
  reg lock_pass_q;
  reg [7:0] pass_run_q;
  reg [7:0] fail_run_q;
  reg lock_evt_lock_q;
  reg lock_evt_loss_q;
  reg [2*METRIC_W-1:0] lock_metric_q;
  wire lock_decide = (lock_step_q == 5'd23) && lock_end_q;
  wire lock_window_pass = lock_coh_q & lock_floor_q;
  wire lock_pass_reached = ({1'b0, pass_run_q} + 9'd1 >= {1'b0, lock_cnt});
  wire lock_fail_reached = ({1'b0, fail_run_q} + 9'd1 >= {1'b0, loss_cnt});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_q          <= 1'b0;
      lock_pass_q     <= 1'b0;
      pass_run_q      <= 8'd0;
      fail_run_q      <= 8'd0;
      lock_evt_lock_q <= 1'b0;
      lock_evt_loss_q <= 1'b0;
      lock_metric_q   <= {(2 * METRIC_W) {1'b0}};
    end else begin
      lock_evt_lock_q <= 1'b0;
      lock_evt_loss_q <= 1'b0;
      if (!enable || restart) begin
        lock_q      <= 1'b0;
        lock_pass_q <= 1'b0;
        pass_run_q  <= 8'd0;
        fail_run_q  <= 8'd0;
        if (!enable) lock_metric_q <= {(2 * METRIC_W) {1'b0}};
      end else if (lock_decide) begin
        lock_pass_q   <= lock_window_pass;
        lock_metric_q <= {lock_metric_rhs[METRIC_W-1:0], lock_metric_lhs[METRIC_W-1:0]};
        if (lock_window_pass) begin
          fail_run_q <= 8'd0;
          if (!lock_q && lock_pass_reached) begin
            lock_q          <= 1'b1;
            lock_evt_lock_q <= 1'b1;
            pass_run_q      <= 8'd0;
          end else if (!lock_q) begin
            pass_run_q <= pass_run_q + 8'd1;
          end
        end else begin
          pass_run_q <= 8'd0;
          if (lock_q && lock_fail_reached) begin
            lock_q          <= 1'b0;
            lock_evt_loss_q <= 1'b1;
            fail_run_q      <= 8'd0;
          end else if (lock_q) begin
            fail_run_q <= fail_run_q + 8'd1;
          end
        end
      end
    end
  end

  // Eb/N0: S1^2 leaves the multiplier at step 28 with 2^E S2 - S1^2, and the normalizer starts at
  // step 29
  wire [XW-1:0] ebn0_s2_scaled = {{(XW - S2W) {1'b0}}, ebn0_s2_done_q} << ebn0_w_done_q;

  rbx_sctc_ebn0 u_ebn0 (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable    (enable),
      .load      ((lock_step_q == 5'd28) && ebn0_end_q),
      .start     ((lock_step_q == 5'd29) && ebn0_end_q),
      .signal    (lock_mul_p[XW-1:0]),
      .noise     (ebn0_s2_scaled - lock_mul_p[XW-1:0]),
      .ebn0      (ebn0),
      .ebn0_valid(ebn0_valid)
  );

  // soft bits from the amplitude of this symbol
  wire soft_valid_w;
  wire [5:0] soft_w;
  wire soft_limit;

  rbx_sctc_softbit u_soft (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable    (enable),
      .start     (lock_step_q == 5'd3),
      .qpsk      (lock_qpsk_q),
      .rail_i    (lock_i_q),
      .rail_q    (lock_q_q),
      .amplitude (amp_q),
      .amp_floor (amp_floor),
      .soft_valid(soft_valid_w),
      .soft_bit  (soft_w),
      .soft_limit(soft_limit)
  );

  // counters
  reg [31:0] symbols_q;
  reg [31:0] bits_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      symbols_q <= 32'd0;
      bits_q    <= 32'd0;
    end else if (!enable) begin
      symbols_q <= 32'd0;
      bits_q    <= 32'd0;
    end else begin
      if (lock_step_q == 5'd1) symbols_q <= symbols_q + 32'd1;
      if (soft_valid_w && lock_q) bits_q <= bits_q + 32'd1;
    end
  end

  assign sym_lock    = lock_q;
  assign pass        = lock_pass_q;
  assign evt_lock    = lock_evt_lock_q;
  assign evt_loss    = lock_evt_loss_q;
  assign evt_sat     = power_sat_q | soft_limit;
  assign pass_run    = pass_run_q;
  assign fail_run    = fail_run_q;
  assign lock_metric = lock_metric_q;
  assign amplitude   = amp_q;
  assign symbols     = symbols_q;
  assign bits        = bits_q;
  assign soft_valid  = soft_valid_w;
  assign soft_bit    = soft_w;

endmodule
