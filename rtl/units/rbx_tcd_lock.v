// Bit-lock detector and Eb/N0 estimate of the telecommand demodulator
//
// A lock window of 2^lock_win symbols passes when the sum of abs(I) - abs(Q) reaches thr times the sum
// of abs(I) + abs(Q) and symbol timing is locked. Timing lock is decided in each window that holds a
// transition: the mean magnitude of the DTTL's normalized error on transitions must stay within
// 5/16 symbol to gain lock and within 5/8 to keep it. An Eb/N0 window of 2^ebn0_win symbols gives S1 = sum abs(D) and S2 = sum D^2, and
// the estimate S1^2 / (2 (2^ebn0_win S2 - S1^2)) is taken as a difference of base-2 logs, each from a
// one-bit-per-clock normalizer and the shared log2 table, so no division is needed.
module rbx_tcd_lock (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        lock_en,
    input  wire        dump_valid,
    input  wire [23:0] dump_i,
    input  wire [23:0] dump_q,
    input  wire [23:0] sym_error,
    input  wire        sym_error_live,
    input  wire        sym_transition,
    input  wire        cpll_lock,
    input  wire [15:0] lock_thr,
    input  wire [ 3:0] lock_win,
    input  wire [ 7:0] lock_cnt,
    input  wire [ 7:0] loss_cnt,
    input  wire [ 3:0] ebn0_win,
    output wire        bit_lock,
    output wire        sym_lock,
    output wire        sc_pass,
    output wire        evt_lock,
    output wire        evt_loss,
    output wire [ 7:0] pass_run,
    output wire [ 7:0] fail_run,
    output wire [23:0] lock_metric,
    output wire [15:0] ebn0,
    output wire        ebn0_valid
);

  // verilator lint_off UNUSEDPARAM
  // the include file defines more names than this module uses
  `include "rbx_tcd_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer DW = RBX_TCD_DUMP_W;
  localparam integer LW = RBX_TCD_LOCK_SUM_W;
  localparam integer S1W = RBX_TCD_S1_W;
  localparam integer S2W = RBX_TCD_S2_W;
  localparam integer XW = 72;
  localparam integer EW = RBX_TCD_EBN0_W;
  localparam integer MUL_W = 37;
  localparam integer MUL_P = 2 * MUL_W;

  // dump magnitudes
  wire [DW-1:0] lock_abs_i = dump_i[DW-1] ? -dump_i : dump_i;
  wire [DW-1:0] lock_abs_q = dump_q[DW-1] ? -dump_q : dump_q;

  // window lengths
  wire [3:0] lock_win_used = (lock_win > RBX_TCD_LOCK_WIN_MAX[3:0]) ? RBX_TCD_LOCK_WIN_MAX[3:0] : lock_win;
  wire [3:0] ebn0_win_used = (ebn0_win < RBX_TCD_EBN0_WIN_MIN[3:0]) ? RBX_TCD_EBN0_WIN_MIN[3:0] :
      (ebn0_win > RBX_TCD_EBN0_WIN_MAX[3:0]) ? RBX_TCD_EBN0_WIN_MAX[3:0] : ebn0_win;
  wire [12:0] lock_win_last = (13'd1 << lock_win_used) - 13'd1;
  wire [12:0] ebn0_win_last = (13'd1 << ebn0_win_used) - 13'd1;

  // per-symbol schedule on the shared multiplier: D^2, then thr times the lock total, then S1^2
  reg [3:0] lock_step_q;
  reg [DW-1:0] lock_abs_i_q;
  reg [DW-1:0] lock_abs_q_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_step_q  <= 4'd0;
      lock_abs_i_q <= {DW{1'b0}};
      lock_abs_q_q <= {DW{1'b0}};
    end else if (!lock_en) begin
      lock_step_q <= 4'd0;
    end else if (dump_valid) begin
      lock_step_q  <= 4'd1;
      lock_abs_i_q <= lock_abs_i;
      lock_abs_q_q <= lock_abs_q;
    end else if (lock_step_q != 4'd0) begin
      lock_step_q <= (lock_step_q == 4'd12) ? 4'd0 : lock_step_q + 4'd1;
    end
  end

  // Window sums at step 4. D^2 leaves the multiplier at step 5 and is added to S2 in two halves, at
  // steps 5 and 6, with the carry registered between them.
  localparam integer S2H = S2W / 2;
  reg [12:0] lock_count_q;
  reg [12:0] ebn0_count_q;
  reg signed [LW-1:0] lock_diff_q;
  reg [LW-1:0] lock_total_q;
  reg [S1W-1:0] ebn0_s1_q;
  reg [S2W-1:0] ebn0_s2_q;
  reg signed [LW-1:0] lock_diff_done_q;
  reg [LW-1:0] lock_total_done_q;
  reg [3:0] lock_win_done_q;
  reg [S1W-1:0] ebn0_s1_done_q;
  reg [S2W-1:0] ebn0_s2_done_q;
  reg [3:0] ebn0_win_done_q;
  reg lock_end_q;
  reg ebn0_end_q;
  wire signed [MUL_P-1:0] lock_mul_p;

  wire signed [LW-1:0] lock_diff_next = lock_diff_q + $signed(
      {{(LW - DW) {1'b0}}, lock_abs_i_q}
  ) - $signed(
      {{(LW - DW) {1'b0}}, lock_abs_q_q}
  );
  wire [LW-1:0] lock_total_next = lock_total_q + {{(LW - DW) {1'b0}}, lock_abs_i_q} +
      {{(LW - DW) {1'b0}}, lock_abs_q_q};
  wire [S1W-1:0] ebn0_s1_next = ebn0_s1_q + {{(S1W - DW) {1'b0}}, lock_abs_i_q};
  reg [S2H:0] ebn0_s2_lo_q;
  reg [S2W-S2H-1:0] ebn0_sq_hi_q;
  wire [S2H:0] ebn0_s2_lo = {1'b0, ebn0_s2_q[S2H-1:0]} + {1'b0, lock_mul_p[S2H-1:0]};
  wire [S2W-S2H-1:0] ebn0_s2_hi = ebn0_s2_q[S2W-1:S2H] + ebn0_sq_hi_q +
      {{(S2W - S2H - 1) {1'b0}}, ebn0_s2_lo_q[S2H]};
  wire [S2W-1:0] ebn0_s2_next = {ebn0_s2_hi, ebn0_s2_lo_q[S2H-1:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_count_q      <= 13'd0;
      ebn0_count_q      <= 13'd0;
      lock_diff_q       <= {LW{1'b0}};
      lock_total_q      <= {LW{1'b0}};
      ebn0_s1_q         <= {S1W{1'b0}};
      lock_diff_done_q  <= {LW{1'b0}};
      lock_total_done_q <= {LW{1'b0}};
      lock_win_done_q   <= 4'd0;
      ebn0_s1_done_q    <= {S1W{1'b0}};
      ebn0_win_done_q   <= 4'd0;
      lock_end_q        <= 1'b0;
      ebn0_end_q        <= 1'b0;
    end else if (!lock_en) begin
      lock_count_q <= 13'd0;
      ebn0_count_q <= 13'd0;
      lock_diff_q  <= {LW{1'b0}};
      lock_total_q <= {LW{1'b0}};
      ebn0_s1_q    <= {S1W{1'b0}};
      lock_end_q   <= 1'b0;
      ebn0_end_q   <= 1'b0;
    end else if (lock_step_q == 4'd4) begin
      lock_end_q <= (lock_count_q >= lock_win_last);
      ebn0_end_q <= (ebn0_count_q >= ebn0_win_last);
      if (lock_count_q >= lock_win_last) begin
        lock_count_q      <= 13'd0;
        lock_diff_q       <= {LW{1'b0}};
        lock_total_q      <= {LW{1'b0}};
        lock_diff_done_q  <= lock_diff_next;
        lock_total_done_q <= lock_total_next;
        lock_win_done_q   <= lock_win_used;
      end else begin
        lock_count_q <= lock_count_q + 13'd1;
        lock_diff_q  <= lock_diff_next;
        lock_total_q <= lock_total_next;
      end
      if (ebn0_count_q >= ebn0_win_last) begin
        ebn0_count_q    <= 13'd0;
        ebn0_s1_q       <= {S1W{1'b0}};
        ebn0_s1_done_q  <= ebn0_s1_next;
        ebn0_win_done_q <= ebn0_win_used;
      end else begin
        ebn0_count_q <= ebn0_count_q + 13'd1;
        ebn0_s1_q    <= ebn0_s1_next;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ebn0_s2_q      <= {S2W{1'b0}};
      ebn0_s2_done_q <= {S2W{1'b0}};
      ebn0_s2_lo_q   <= {(S2H + 1) {1'b0}};
      ebn0_sq_hi_q   <= {(S2W - S2H) {1'b0}};
    end else if (!lock_en) begin
      ebn0_s2_q <= {S2W{1'b0}};
    end else if (lock_step_q == 4'd5) begin
      ebn0_s2_lo_q <= ebn0_s2_lo;
      ebn0_sq_hi_q <= lock_mul_p[S2W-1:S2H];
    end else if (lock_step_q == 4'd6) begin
      if (ebn0_end_q) begin
        ebn0_s2_q      <= {S2W{1'b0}};
        ebn0_s2_done_q <= ebn0_s2_next;
      end else begin
        ebn0_s2_q <= ebn0_s2_next;
      end
    end
  end

  // Symbol timing: sum of min(abs(e), 1) and count of transitions, closed at step 7 after the DTTL
  // error of the symbol is out, and compared at step 8.
  localparam integer TW = RBX_TCD_SYM_SUM_W;
  localparam [TW-1:0] ERR_ONE = 1 << RBX_TCD_ERR_FRAC;
  wire [23:0] sym_abs = sym_error[23] ? -sym_error : sym_error;
  wire [TW-1:0] sym_term = (!sym_error_live || !sym_transition) ? {TW{1'b0}} :
      (sym_abs >= ERR_ONE[23:0]) ? ERR_ONE : {{(TW - 24) {1'b0}}, sym_abs};
  wire sym_count_one = sym_error_live & sym_transition;
  reg [TW-1:0] sym_sum_q;
  reg [8:0] sym_count_q;
  reg [TW-1:0] sym_sum_done_q;
  reg [8:0] sym_count_done_q;
  reg sym_lock_q;
  reg lock_q;

  // thresholds times the count: 5/16 and 5/8 with 16 fraction bits
  wire [TW-1:0] sym_count_ext = {{(TW - 9) {1'b0}}, sym_count_done_q};
  wire [TW-1:0] sym_gain_limit = (sym_count_ext << 14) + (sym_count_ext << 12);
  wire [TW-1:0] sym_keep_limit = (sym_count_ext << 15) + (sym_count_ext << 13);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_sum_q        <= {TW{1'b0}};
      sym_count_q      <= 9'd0;
      sym_sum_done_q   <= {TW{1'b0}};
      sym_count_done_q <= 9'd0;
      sym_lock_q       <= 1'b0;
    end else if (!lock_en) begin
      sym_sum_q        <= {TW{1'b0}};
      sym_count_q      <= 9'd0;
      sym_sum_done_q   <= {TW{1'b0}};
      sym_count_done_q <= 9'd0;
      sym_lock_q       <= 1'b0;
    end else begin
      if (!cpll_lock) sym_lock_q <= 1'b0;
      if (lock_step_q == 4'd7) begin
        if (lock_end_q) begin
          sym_sum_q        <= {TW{1'b0}};
          sym_count_q      <= 9'd0;
          sym_sum_done_q   <= sym_sum_q + sym_term;
          sym_count_done_q <= sym_count_q + {8'd0, sym_count_one};
        end else begin
          sym_sum_q   <= sym_sum_q + sym_term;
          sym_count_q <= sym_count_q + {8'd0, sym_count_one};
        end
      end
      if (lock_step_q == 4'd8 && lock_end_q && cpll_lock && sym_count_done_q != 9'd0) begin
        sym_lock_q <= (sym_sum_done_q <= (lock_q ? sym_keep_limit : sym_gain_limit));
      end
    end
  end

  reg signed [MUL_W-1:0] lock_mul_a;
  reg signed [MUL_W-1:0] lock_mul_b;

  always @(*) begin
    lock_mul_a = {MUL_W{1'b0}};
    lock_mul_b = {MUL_W{1'b0}};
    case (lock_step_q)
      4'd1: begin
        lock_mul_a = {{(MUL_W - DW) {1'b0}}, lock_abs_i_q};
        lock_mul_b = {{(MUL_W - DW) {1'b0}}, lock_abs_i_q};
      end
      4'd5: begin
        lock_mul_a = {{(MUL_W - 16) {1'b0}}, lock_thr};
        lock_mul_b = {{(MUL_W - LW) {1'b0}}, lock_total_done_q};
      end
      4'd6: begin
        lock_mul_a = {1'b0, ebn0_s1_done_q};
        lock_mul_b = {1'b0, ebn0_s1_done_q};
      end
      default: ;
    endcase
  end

  rbx_mul #(
      .A_W(MUL_W),
      .B_W(MUL_W),
      .STAGES(4)
  ) u_mul (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(1'b0),
      .a(lock_mul_a),
      .b(lock_mul_b),
      // verilator lint_off PINCONNECTEMPTY
      .out_valid(),
      // verilator lint_on PINCONNECTEMPTY
      .p(lock_mul_p)
  );

  // lock decision at step 9
  reg [7:0] pass_run_q;
  reg [7:0] fail_run_q;
  reg lock_evt_lock_q;
  reg lock_evt_loss_q;
  reg signed [DW-1:0] lock_metric_q;
  wire signed [MUL_P-1:0] lock_lhs = {
    {(MUL_P - LW - 16) {lock_diff_done_q[LW-1]}}, lock_diff_done_q, 16'd0
  };
  wire lock_decide = (lock_step_q == 4'd9) && lock_end_q;
  wire lock_sc_pass = (lock_lhs >= lock_mul_p) && cpll_lock;
  wire lock_pass = lock_sc_pass && sym_lock_q;
  reg lock_sc_pass_q;
  wire lock_pass_reached = ({1'b0, pass_run_q} + 9'd1 >= {1'b0, lock_cnt});
  wire lock_fail_reached = ({1'b0, fail_run_q} + 9'd1 >= {1'b0, loss_cnt});
  // verilator lint_off UNUSEDSIGNAL
  // the mean of a window fits the dump width
  wire signed [LW-1:0] lock_mean = lock_diff_done_q >>> lock_win_done_q;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_run_q      <= 8'd0;
      fail_run_q      <= 8'd0;
      lock_q          <= 1'b0;
      lock_evt_lock_q <= 1'b0;
      lock_evt_loss_q <= 1'b0;
      lock_metric_q   <= {DW{1'b0}};
      lock_sc_pass_q  <= 1'b0;
    end else begin
      lock_evt_lock_q <= 1'b0;
      lock_evt_loss_q <= 1'b0;
      if (!lock_en) begin
        pass_run_q     <= 8'd0;
        fail_run_q     <= 8'd0;
        lock_q         <= 1'b0;
        lock_metric_q  <= {DW{1'b0}};
        lock_sc_pass_q <= 1'b0;
      end else if (!cpll_lock && lock_q) begin
        pass_run_q      <= 8'd0;
        fail_run_q      <= 8'd0;
        lock_q          <= 1'b0;
        lock_evt_loss_q <= 1'b1;
        lock_sc_pass_q  <= 1'b0;
      end else if (lock_decide) begin
        lock_metric_q  <= lock_mean[DW-1:0];
        lock_sc_pass_q <= lock_sc_pass;
        if (lock_pass) begin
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

  // Eb/N0: S1^2 and 2^w S2 - S1^2, normalized one bit per clock. S1^2 goes to the normalizer at
  // step 10, the difference is taken in two halves at steps 10 and 11, and the normalizer starts at
  // step 12.
  localparam integer XH = XW / 2;
  reg [XW-1:0] ebn0_sig_q;
  reg [XW-1:0] ebn0_var_q;
  reg [6:0] ebn0_sig_exp_q;
  reg [6:0] ebn0_var_exp_q;
  reg ebn0_norm_q;
  reg ebn0_zero_q;
  reg [XW-1:0] ebn0_s2_scaled_q;
  reg [XH-1:0] ebn0_var_lo_q;
  reg ebn0_borrow_q;
  wire [XW-1:0] ebn0_s2_scaled = {{(XW - S2W) {1'b0}}, ebn0_s2_done_q} << ebn0_win_done_q;
  wire [XH:0] ebn0_var_lo = {1'b0, ebn0_s2_scaled_q[XH-1:0]} - {1'b0, lock_mul_p[XH-1:0]};
  wire [XW-XH-1:0] ebn0_var_hi = ebn0_s2_scaled_q[XW-1:XH] - ebn0_sig_q[XW-1:XH] -
      {{(XW - XH - 1) {1'b0}}, ebn0_borrow_q};
  wire ebn0_sig_done = ebn0_sig_q[XW-1] | (ebn0_sig_exp_q == 7'd0);
  wire ebn0_var_done = ebn0_var_q[XW-1] | (ebn0_var_exp_q == 7'd0);
  wire [6:0] ebn0_top = XW[6:0] - 7'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ebn0_s2_scaled_q <= {XW{1'b0}};
      ebn0_var_lo_q    <= {XH{1'b0}};
      ebn0_borrow_q    <= 1'b0;
    end else begin
      ebn0_s2_scaled_q <= ebn0_s2_scaled;
      if (lock_step_q == 4'd10) begin
        ebn0_var_lo_q <= ebn0_var_lo[XH-1:0];
        ebn0_borrow_q <= ebn0_var_lo[XH];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ebn0_sig_q     <= {XW{1'b0}};
      ebn0_var_q     <= {XW{1'b0}};
      ebn0_sig_exp_q <= 7'd0;
      ebn0_var_exp_q <= 7'd0;
      ebn0_norm_q    <= 1'b0;
      ebn0_zero_q    <= 1'b0;
    end else if (!lock_en) begin
      ebn0_norm_q <= 1'b0;
    end else if (lock_step_q == 4'd10 && ebn0_end_q) begin
      ebn0_sig_q <= lock_mul_p[XW-1:0];
    end else if (lock_step_q == 4'd11 && ebn0_end_q) begin
      ebn0_var_q <= {ebn0_var_hi, ebn0_var_lo_q};
    end else if (lock_step_q == 4'd12 && ebn0_end_q) begin
      ebn0_sig_exp_q <= ebn0_top;
      ebn0_var_exp_q <= ebn0_top;
      ebn0_norm_q    <= 1'b1;
      ebn0_zero_q    <= (ebn0_var_q == {XW{1'b0}}) || (ebn0_sig_q == {XW{1'b0}});
    end else if (ebn0_norm_q) begin
      if (!ebn0_sig_done) begin
        ebn0_sig_q     <= ebn0_sig_q << 1;
        ebn0_sig_exp_q <= ebn0_sig_exp_q - 7'd1;
      end
      if (!ebn0_var_done) begin
        ebn0_var_q     <= ebn0_var_q << 1;
        ebn0_var_exp_q <= ebn0_var_exp_q - 7'd1;
      end
      if (ebn0_sig_done && ebn0_var_done) ebn0_norm_q <= 1'b0;
    end
  end

  // log2 mantissas from the shared table (10 fraction bits, sampled at mid-interval)
  wire [9:0] ebn0_sig_frac;
  wire [9:0] ebn0_var_frac;

  rbx_agc_log2_rom u_log_sig (
      .index(ebn0_sig_q[XW-2-:8]),
      .data (ebn0_sig_frac)
  );

  rbx_agc_log2_rom u_log_var (
      .index(ebn0_var_q[XW-2-:8]),
      .data (ebn0_var_frac)
  );

  // 10 log10(2) is 771 / 256; the log difference has 10 fraction bits and the result 8. The
  // difference, the scaled value and the rounded result each take a clock after the normalizer ends.
  wire signed [17:0] ebn0_diff = $signed(
      {1'b0, ebn0_sig_exp_q, ebn0_sig_frac}
  ) - $signed(
      {1'b0, ebn0_var_exp_q, ebn0_var_frac}
  ) - 18'sd1024;
  reg signed [17:0] ebn0_diff_q;
  reg signed [27:0] ebn0_scaled_q;
  wire signed [27:0] ebn0_diff_ext = {{10{ebn0_diff_q[17]}}, ebn0_diff_q};
  wire signed [27:0] ebn0_scaled = (ebn0_diff_ext <<< 9) + (ebn0_diff_ext <<< 8) + (ebn0_diff_ext <<< 1) + ebn0_diff_ext;
  wire signed [17:0] ebn0_quo = ebn0_scaled_q[27:10];
  wire [9:0] ebn0_rem = ebn0_scaled_q[9:0];
  wire ebn0_up = (ebn0_rem > 10'd512) || (ebn0_rem == 10'd512 && ebn0_quo[0]);
  // verilator lint_off UNUSEDSIGNAL
  // the estimate is below 2^15 LSB in magnitude (at most 190 dB)
  wire signed [17:0] ebn0_rounded = ebn0_quo + {17'd0, ebn0_up};
  // verilator lint_on UNUSEDSIGNAL
  reg signed [EW-1:0] ebn0_q;
  reg ebn0_valid_q;
  reg ebn0_norm_last_q;
  reg [2:0] ebn0_fin_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ebn0_diff_q   <= 18'sd0;
      ebn0_scaled_q <= 28'sd0;
    end else begin
      ebn0_diff_q   <= ebn0_diff;
      ebn0_scaled_q <= ebn0_scaled;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ebn0_q           <= {EW{1'b0}};
      ebn0_valid_q     <= 1'b0;
      ebn0_norm_last_q <= 1'b0;
      ebn0_fin_q       <= 3'd0;
    end else if (!lock_en) begin
      ebn0_q           <= {EW{1'b0}};
      ebn0_valid_q     <= 1'b0;
      ebn0_norm_last_q <= 1'b0;
      ebn0_fin_q       <= 3'd0;
    end else begin
      ebn0_norm_last_q <= ebn0_norm_q;
      ebn0_fin_q       <= {ebn0_fin_q[1:0], ebn0_norm_last_q & ~ebn0_norm_q};
      if (ebn0_fin_q[2]) begin
        ebn0_valid_q <= 1'b1;
        if (ebn0_zero_q) ebn0_q <= {1'b0, {(EW - 1) {1'b1}}};
        else ebn0_q <= ebn0_rounded[EW-1:0];
      end
    end
  end

  assign bit_lock    = lock_q;
  assign sym_lock    = sym_lock_q;
  assign sc_pass     = lock_sc_pass_q;
  assign evt_lock    = lock_evt_lock_q;
  assign evt_loss    = lock_evt_loss_q;
  assign pass_run    = pass_run_q;
  assign fail_run    = fail_run_q;
  assign lock_metric = lock_metric_q;
  assign ebn0        = ebn0_q;
  assign ebn0_valid  = ebn0_valid_q;

endmodule
