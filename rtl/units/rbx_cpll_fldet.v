// Sideband false-lock detector
//
// The wipe-off output is summed in eights to 1 Msps and correlated at plus and minus each of four
// offsets. Each correlation is coherent over a segment of 2^s samples, and its power is summed over
// 2^n segments. A decision flags false lock when one side of an offset is stronger than r/256 times
// the other side, and of the flagged offsets the one with the largest side ratio is reported. All
// work runs on a fixed 64-clock schedule per 1 Msps sample on one multiplier.
module rbx_cpll_fldet (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         fl_enable,
    input  wire         wo_valid,
    input  wire [ 15:0] wo_i,
    input  wire [ 15:0] wo_q,
    input  wire [  3:0] fl_seg_log2,
    input  wire [  3:0] fl_nseg_log2,
    input  wire [ 15:0] fl_ratio,
    input  wire [ 95:0] fl_offsets,
    output wire [ 19:0] fl_trig_phase,
    input  wire [ 15:0] fl_sin,
    input  wire [ 15:0] fl_cos,
    output wire         fl_detect,
    output wire         fl_decided,
    output wire [  1:0] fl_index,
    output wire         fl_lower,
    output wire [127:0] fl_power
);

  // verilator lint_off UNUSEDPARAM
  // shared include, this module uses only some of its fields
  `include "rbx_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer N = 4;
  localparam integer IQ_W = 16;
  localparam integer OFF_W = 24;
  localparam integer DEC_W = IQ_W + 3;
  localparam integer CORR_W = 18;
  localparam integer SEG_W = CORR_W + 10;
  localparam integer POW_W = 44;
  localparam integer NORM_W = 17;
  localparam integer MUL_W = 18;
  localparam integer P_W = 2 * MUL_W;
  localparam integer MUL_STAGES = 3;
  localparam integer SLOT_W = 6;
  localparam integer TRIG_SHIFT = RBX_TRIG_W - 1;

  // schedule within one 1 Msps sample
  // The sin/cos unit is shared with the wipe-off, which uses it in the clock after each AGC strobe.
  // That clock falls on slots 3, 11, 19 and so on, because slot 0 follows the wipe-off output by
  // a fixed pipeline, so our lookups go in slots 4 to 7.
  localparam [SLOT_W-1:0] SLOT_TRIG = 6'd4;
  localparam [SLOT_W-1:0] SLOT_TRIG_OUT = SLOT_TRIG + RBX_SINCOS_LAT[SLOT_W-1:0];
  localparam [SLOT_W-1:0] SLOT_CORR = 6'd12;
  localparam [SLOT_W-1:0] SLOT_CORR_OUT = SLOT_CORR + MUL_STAGES[SLOT_W-1:0];
  localparam [SLOT_W-1:0] SLOT_NORM = 6'd24;
  localparam [SLOT_W-1:0] SLOT_SQ = 6'd32;
  localparam [SLOT_W-1:0] SLOT_SQ_OUT = SLOT_SQ + MUL_STAGES[SLOT_W-1:0];
  localparam [SLOT_W-1:0] SLOT_CMP = 6'd32;
  localparam [SLOT_W-1:0] SLOT_CMP_OUT = SLOT_CMP + MUL_STAGES[SLOT_W-1:0];
  localparam [SLOT_W-1:0] SLOT_RANK = 6'd40;
  localparam [SLOT_W-1:0] SLOT_RANK_OUT = SLOT_RANK + MUL_STAGES[SLOT_W-1:0];
  localparam [SLOT_W-1:0] SLOT_DECIDE = 6'd55;
  localparam [SLOT_W-1:0] SLOT_CLEAR = 6'd56;
  localparam [SLOT_W-1:0] N_TRIG = 6'd4;
  localparam [SLOT_W-1:0] N_CORR = 6'd16;
  localparam [SLOT_W-1:0] N_CMP = 6'd8;
  localparam [SLOT_W-1:0] N_RANK = 6'd12;
  localparam integer N_PAIR = 6;

  // decimation by eight
  reg signed [DEC_W-1:0] fl_dec_acc_q;
  reg signed [DEC_W-1:0] fl_dec_acc_i_q;
  reg [2:0] fl_dec_count_q;
  reg signed [IQ_W-1:0] fl_dec_i_q;
  reg signed [IQ_W-1:0] fl_dec_q_q;
  wire signed [DEC_W-1:0] fl_dec_sum_i = fl_dec_acc_i_q + {{3{wo_i[IQ_W-1]}}, wo_i};
  wire signed [DEC_W-1:0] fl_dec_sum_q = fl_dec_acc_q + {{3{wo_q[IQ_W-1]}}, wo_q};
  wire fl_dec_end = fl_enable & wo_valid & (fl_dec_count_q == 3'd7);

  // sum / 8 rounded half to even; it cannot leave 16 bits
  function [IQ_W-1:0] fl_dec_round;
    input signed [DEC_W-1:0] sum;
    // verilator lint_off UNUSEDSIGNAL
    // a mean of eight 16-bit samples fits 16 bits
    reg signed [DEC_W-1:0] rounded;
    // verilator lint_on UNUSEDSIGNAL
    begin
      rounded = (sum + 19'sd3 + $signed({{(DEC_W - 1) {1'b0}}, sum[3]})) >>> 3;
      fl_dec_round = rounded[IQ_W-1:0];
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fl_dec_acc_i_q <= {DEC_W{1'b0}};
      fl_dec_acc_q   <= {DEC_W{1'b0}};
      fl_dec_count_q <= 3'd0;
      fl_dec_i_q     <= {IQ_W{1'b0}};
      fl_dec_q_q     <= {IQ_W{1'b0}};
    end else if (!fl_enable) begin
      fl_dec_acc_i_q <= {DEC_W{1'b0}};
      fl_dec_acc_q   <= {DEC_W{1'b0}};
      fl_dec_count_q <= 3'd0;
    end else if (wo_valid) begin
      fl_dec_count_q <= fl_dec_count_q + 3'd1;
      if (fl_dec_end) begin
        fl_dec_acc_i_q <= {DEC_W{1'b0}};
        fl_dec_acc_q   <= {DEC_W{1'b0}};
        fl_dec_i_q     <= fl_dec_round(fl_dec_sum_i);
        fl_dec_q_q     <= fl_dec_round(fl_dec_sum_q);
      end else begin
        fl_dec_acc_i_q <= fl_dec_sum_i;
        fl_dec_acc_q   <= fl_dec_sum_q;
      end
    end
  end

  // slot counter
  reg [SLOT_W-1:0] fl_slot_q;
  reg fl_active_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fl_slot_q   <= {SLOT_W{1'b0}};
      fl_active_q <= 1'b0;
    end else if (!fl_enable) begin
      fl_slot_q   <= {SLOT_W{1'b0}};
      fl_active_q <= 1'b0;
    end else if (fl_dec_end) begin
      fl_slot_q   <= {SLOT_W{1'b0}};
      fl_active_q <= 1'b1;
    end else if (fl_active_q) begin
      fl_slot_q <= fl_slot_q + 1'b1;
      if (fl_slot_q == {SLOT_W{1'b1}}) begin
        fl_active_q <= 1'b0;
      end
    end
  end

  wire [SLOT_W-1:0] fl_slot = fl_slot_q;
  wire fl_in_trig = fl_active_q & (fl_slot >= SLOT_TRIG) & (fl_slot < SLOT_TRIG + N_TRIG);
  wire fl_in_trig_out = fl_active_q & (fl_slot >= SLOT_TRIG_OUT) & (fl_slot < SLOT_TRIG_OUT + N_TRIG);
  wire fl_in_corr = fl_active_q & (fl_slot >= SLOT_CORR) & (fl_slot < SLOT_CORR + N_CORR);
  wire fl_in_corr_out = fl_active_q & (fl_slot >= SLOT_CORR_OUT) & (fl_slot < SLOT_CORR_OUT + N_CORR);
  // verilator lint_off UNUSEDSIGNAL
  // only the low bits of each job number are used as indices
  wire [SLOT_W-1:0] fl_trig_j = fl_slot - SLOT_TRIG;
  wire [SLOT_W-1:0] fl_trig_out_j = fl_slot - SLOT_TRIG_OUT;
  wire [SLOT_W-1:0] fl_corr_j = fl_slot - SLOT_CORR;
  wire [SLOT_W-1:0] fl_corr_out_j = fl_slot - SLOT_CORR_OUT;
  wire [SLOT_W-1:0] fl_sq_j = fl_slot - SLOT_SQ;
  wire [SLOT_W-1:0] fl_sq_out_j = fl_slot - SLOT_SQ_OUT;
  wire [SLOT_W-1:0] fl_cmp_j = fl_slot - SLOT_CMP;
  wire [SLOT_W-1:0] fl_cmp_out_j = fl_slot - SLOT_CMP_OUT;
  wire [SLOT_W-1:0] fl_rank_j = fl_slot - SLOT_RANK;
  wire [SLOT_W-1:0] fl_rank_out_j = fl_slot - SLOT_RANK_OUT;
  // verilator lint_on UNUSEDSIGNAL

  // segment and decision counters
  wire [3:0] fl_seg = (fl_seg_log2 < 4'd4) ? 4'd4 : (fl_seg_log2 > 4'd10) ? 4'd10 : fl_seg_log2;
  wire [3:0] fl_nseg = (fl_nseg_log2 > 4'd8) ? 4'd8 : fl_nseg_log2;
  reg [9:0] fl_seg_count_q;
  reg [7:0] fl_nseg_count_q;
  reg fl_seg_end_q;
  reg fl_decide_q;
  wire [9:0] fl_seg_last = ({{9{1'b0}}, 1'b1} << fl_seg) - 1'b1;
  wire [7:0] fl_nseg_last = ({{7{1'b0}}, 1'b1} << fl_nseg) - 1'b1;
  wire fl_in_sq = fl_seg_end_q & fl_active_q & (fl_slot >= SLOT_SQ) & (fl_slot < SLOT_SQ + N_CORR);
  wire fl_in_sq_out = fl_seg_end_q & fl_active_q & (fl_slot >= SLOT_SQ_OUT) &
      (fl_slot < SLOT_SQ_OUT + N_CORR);
  wire fl_in_cmp = fl_decide_q & ~fl_seg_end_q & fl_active_q & (fl_slot >= SLOT_CMP) &
      (fl_slot < SLOT_CMP + N_CMP);
  wire fl_in_cmp_out = fl_decide_q & ~fl_seg_end_q & fl_active_q & (fl_slot >= SLOT_CMP_OUT) &
      (fl_slot < SLOT_CMP_OUT + N_CMP);
  wire fl_in_rank = fl_decide_q & ~fl_seg_end_q & fl_active_q & (fl_slot >= SLOT_RANK) &
      (fl_slot < SLOT_RANK + N_RANK);
  wire fl_in_rank_out = fl_decide_q & ~fl_seg_end_q & fl_active_q & (fl_slot >= SLOT_RANK_OUT) &
      (fl_slot < SLOT_RANK_OUT + N_RANK);
  wire fl_in_norm = fl_decide_q & ~fl_seg_end_q & fl_active_q & (fl_slot >= SLOT_NORM) &
      (fl_slot < SLOT_NORM + N_TRIG);
  wire [1:0] fl_norm_k = fl_slot[1:0] - SLOT_NORM[1:0];
  wire fl_at_decide = fl_decide_q & ~fl_seg_end_q & fl_active_q & (fl_slot == SLOT_DECIDE);
  wire fl_at_clear = fl_seg_end_q & fl_active_q & (fl_slot == SLOT_CLEAR);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fl_seg_count_q  <= 10'd0;
      fl_nseg_count_q <= 8'd0;
      fl_seg_end_q    <= 1'b0;
      fl_decide_q     <= 1'b0;
    end else if (!fl_enable) begin
      fl_seg_count_q  <= 10'd0;
      fl_nseg_count_q <= 8'd0;
      fl_seg_end_q    <= 1'b0;
      fl_decide_q     <= 1'b0;
    end else begin
      if (fl_dec_end) begin
        fl_seg_end_q <= (fl_seg_count_q >= fl_seg_last);
        if (fl_seg_count_q >= fl_seg_last) begin
          fl_seg_count_q <= 10'd0;
        end else begin
          fl_seg_count_q <= fl_seg_count_q + 10'd1;
        end
      end
      if (fl_at_clear) begin
        if (fl_nseg_count_q >= fl_nseg_last) begin
          fl_nseg_count_q <= 8'd0;
          fl_decide_q     <= 1'b1;
        end else begin
          fl_nseg_count_q <= fl_nseg_count_q + 8'd1;
        end
      end
      if (fl_at_decide) begin
        fl_decide_q <= 1'b0;
      end
    end
  end

  // offset oscillators and the shared sin/cos
  reg [OFF_W-1:0] fl_phase_q[0:N-1];
  reg signed [RBX_TRIG_W-1:0] fl_cos_q[0:N-1];
  reg signed [RBX_TRIG_W-1:0] fl_sin_q[0:N-1];
  wire [1:0] fl_trig_k = fl_trig_j[1:0];
  wire [1:0] fl_trig_out_k = fl_trig_out_j[1:0];
  integer k;

  // phase truncation only rotates each correlation, which the power test ignores
  assign fl_trig_phase = fl_phase_q[fl_trig_k][OFF_W-1:OFF_W-RBX_TRIG_PHASE_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < N; k = k + 1) begin
        fl_phase_q[k] <= {OFF_W{1'b0}};
        fl_cos_q[k]   <= {RBX_TRIG_W{1'b0}};
        fl_sin_q[k]   <= {RBX_TRIG_W{1'b0}};
      end
    end else if (!fl_enable) begin
      for (k = 0; k < N; k = k + 1) begin
        fl_phase_q[k] <= {OFF_W{1'b0}};
      end
    end else begin
      if (fl_in_trig) begin
        fl_phase_q[fl_trig_k] <= fl_phase_q[fl_trig_k] + fl_offsets[fl_trig_k*OFF_W+:OFF_W];
      end
      if (fl_in_trig_out) begin
        fl_cos_q[fl_trig_out_k] <= fl_cos;
        fl_sin_q[fl_trig_out_k] <= fl_sin;
      end
    end
  end

  // segment correlations and power sums
  reg signed [SEG_W-1:0] fl_up_re_q[0:N-1];
  reg signed [SEG_W-1:0] fl_up_im_q[0:N-1];
  reg signed [SEG_W-1:0] fl_lo_re_q[0:N-1];
  reg signed [SEG_W-1:0] fl_lo_im_q[0:N-1];
  reg [POW_W-1:0] fl_pow_up_q[0:N-1];
  reg [POW_W-1:0] fl_pow_lo_q[0:N-1];
  reg [NORM_W-1:0] fl_norm_up_q[0:N-1];
  reg [NORM_W-1:0] fl_norm_lo_q[0:N-1];
  reg signed [P_W-1:0] fl_held_q;
  reg [N-1:0] fl_flag_up_q;
  reg [N_PAIR-1:0] fl_rank_lt_q;
  reg [N-1:0] fl_flag_lo_q;

  // correlation products per offset k: I cos, Q sin, Q cos, I sin
  wire [1:0] fl_corr_k = fl_corr_j[3:2];
  wire [1:0] fl_corr_op = fl_corr_j[1:0];
  wire [1:0] fl_corr_out_k = fl_corr_out_j[3:2];
  wire [1:0] fl_corr_out_op = fl_corr_out_j[1:0];
  wire [1:0] fl_sq_k = fl_sq_j[3:2];
  wire [1:0] fl_sq_which = fl_sq_j[1:0];
  wire [1:0] fl_sq_out_k = fl_sq_out_j[3:2];
  wire fl_sq_out_side = fl_sq_out_j[1];
  wire fl_sq_out_second = fl_sq_out_j[0];
  wire [1:0] fl_cmp_k = fl_cmp_j[2:1];
  wire fl_cmp_side = fl_cmp_j[0];
  wire [1:0] fl_cmp_out_k = fl_cmp_out_j[2:1];
  wire fl_cmp_out_side = fl_cmp_out_j[0];

  // segment sum to an 18-bit mean, rounded half to even
  function [CORR_W-1:0] fl_seg_mean;
    input signed [SEG_W-1:0] sum;
    input [3:0] shift;
    reg signed [SEG_W-1:0] half;
    // verilator lint_off UNUSEDSIGNAL
    // a segment mean fits the 18-bit correlation width
    reg signed [SEG_W-1:0] rounded;
    // verilator lint_on UNUSEDSIGNAL
    begin
      half = ({{(SEG_W - 1) {1'b0}}, 1'b1} << (shift - 1)) - 1;
      rounded = (sum + half + $signed({{(SEG_W - 1) {1'b0}}, sum[{1'b0, shift}]})) >>> shift;
      fl_seg_mean = rounded[CORR_W-1:0];
    end
  endfunction

  reg signed [SEG_W-1:0] fl_sq_source;

  always @(*) begin
    case (fl_sq_which)
      2'd0: fl_sq_source = fl_up_re_q[fl_sq_k];
      2'd1: fl_sq_source = fl_up_im_q[fl_sq_k];
      2'd2: fl_sq_source = fl_lo_re_q[fl_sq_k];
      default: fl_sq_source = fl_lo_im_q[fl_sq_k];
    endcase
  end

  wire signed [CORR_W-1:0] fl_sq_value = fl_seg_mean(fl_sq_source, fl_seg);

  reg fl_mul_valid;
  reg signed [MUL_W-1:0] fl_mul_a;
  reg signed [MUL_W-1:0] fl_mul_b;

  // Ratio ranking. Pair p compares offsets a and b by big(a) small(b) against big(b) small(a), which
  // orders the side ratios big/small without a divide and copes with an empty side.
  reg [NORM_W-1:0] fl_big[0:N-1];
  reg [NORM_W-1:0] fl_small[0:N-1];
  reg [1:0] fl_rank_a;
  reg [1:0] fl_rank_b;
  wire fl_rank_second = fl_rank_j[0];
  wire fl_rank_out_second = fl_rank_out_j[0];
  wire [2:0] fl_rank_pair = fl_rank_j[3:1];
  wire [2:0] fl_rank_out_pair = fl_rank_out_j[3:1];

  always @(*) begin
    for (k = 0; k < N; k = k + 1) begin
      if (fl_norm_lo_q[k] > fl_norm_up_q[k]) begin
        fl_big[k]   = fl_norm_lo_q[k];
        fl_small[k] = fl_norm_up_q[k];
      end else begin
        fl_big[k]   = fl_norm_up_q[k];
        fl_small[k] = fl_norm_lo_q[k];
      end
    end
  end

  always @(*) begin
    case (fl_rank_pair)
      3'd0: {fl_rank_a, fl_rank_b} = {2'd0, 2'd1};
      3'd1: {fl_rank_a, fl_rank_b} = {2'd0, 2'd2};
      3'd2: {fl_rank_a, fl_rank_b} = {2'd0, 2'd3};
      3'd3: {fl_rank_a, fl_rank_b} = {2'd1, 2'd2};
      3'd4: {fl_rank_a, fl_rank_b} = {2'd1, 2'd3};
      default: {fl_rank_a, fl_rank_b} = {2'd2, 2'd3};
    endcase
  end
  // verilator lint_off UNUSEDSIGNAL
  // products are picked up by the fixed schedule, not by their valid
  wire fl_prod_valid;
  // verilator lint_on UNUSEDSIGNAL
  wire signed [P_W-1:0] fl_prod;

  always @(*) begin
    fl_mul_valid = 1'b0;
    fl_mul_a = {MUL_W{1'b0}};
    fl_mul_b = {MUL_W{1'b0}};
    if (fl_in_corr) begin
      fl_mul_valid = 1'b1;
      fl_mul_a = (fl_corr_op == 2'd0 || fl_corr_op == 2'd3) ?
          {{2{fl_dec_i_q[IQ_W-1]}}, fl_dec_i_q} : {{2{fl_dec_q_q[IQ_W-1]}}, fl_dec_q_q};
      fl_mul_b = (fl_corr_op == 2'd0 || fl_corr_op == 2'd2) ?
          {{2{fl_cos_q[fl_corr_k][RBX_TRIG_W-1]}}, fl_cos_q[fl_corr_k]} :
          {{2{fl_sin_q[fl_corr_k][RBX_TRIG_W-1]}}, fl_sin_q[fl_corr_k]};
    end else if (fl_in_sq) begin
      fl_mul_valid = 1'b1;
      fl_mul_a = fl_sq_value;
      fl_mul_b = fl_sq_value;
    end else if (fl_in_cmp) begin
      fl_mul_valid = 1'b1;
      fl_mul_a = {2'b00, fl_ratio};
      fl_mul_b = fl_cmp_side ? {1'b0, fl_norm_up_q[fl_cmp_k]} : {1'b0, fl_norm_lo_q[fl_cmp_k]};
    end else if (fl_in_rank) begin
      fl_mul_valid = 1'b1;
      fl_mul_a = {1'b0, fl_rank_second ? fl_big[fl_rank_b] : fl_big[fl_rank_a]};
      fl_mul_b = {1'b0, fl_rank_second ? fl_small[fl_rank_a] : fl_small[fl_rank_b]};
    end
  end

  rbx_mul #(
      .A_W   (MUL_W),
      .B_W   (MUL_W),
      .STAGES(MUL_STAGES)
  ) u_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fl_mul_valid),
      .a        (fl_mul_a),
      .b        (fl_mul_b),
      .out_valid(fl_prod_valid),
      .p        (fl_prod)
  );

  // pair sums of the correlation products, rounded half to even to 18 bits
  wire signed [P_W:0] fl_pair_plus = {fl_held_q[P_W-1], fl_held_q} + {fl_prod[P_W-1], fl_prod};
  wire signed [P_W:0] fl_pair_minus = {fl_held_q[P_W-1], fl_held_q} - {fl_prod[P_W-1], fl_prod};

  function signed [SEG_W-1:0] fl_pair_round;
    input signed [P_W:0] pair;
    reg signed [P_W:0] rounded;
    begin
      rounded = (pair + $signed({{(P_W + 1 - TRIG_SHIFT) {1'b0}}, {(TRIG_SHIFT - 1) {1'b1}}}) +
                 $signed({{P_W{1'b0}}, pair[TRIG_SHIFT]})) >>> TRIG_SHIFT;
      fl_pair_round = {{(SEG_W - CORR_W) {rounded[CORR_W-1]}}, rounded[CORR_W-1:0]};
    end
  endfunction

  wire signed [SEG_W-1:0] fl_pair_plus_r = fl_pair_round(fl_pair_plus);
  wire signed [SEG_W-1:0] fl_pair_minus_r = fl_pair_round(fl_pair_minus);
  wire [POW_W-1:0] fl_sq_pair = {{(POW_W - P_W) {1'b0}}, fl_held_q} +
      {{(POW_W - P_W) {1'b0}}, fl_prod};

  // Pair sums are registered and go into their accumulators in the next clock. The last
  // correlation lands in slot 31, before the squares read it from slot 32, and the last power
  // in slot 51, before the decision clears the powers in slot 55. The power that a sum goes into
  // is read out with it, because no other clock writes that power in between.
  reg fl_corr_add_q;
  reg fl_corr_add_im_q;
  reg [1:0] fl_corr_add_k_q;
  reg signed [SEG_W-1:0] fl_pair_plus_q;
  reg signed [SEG_W-1:0] fl_pair_minus_q;
  reg fl_sq_add_q;
  reg fl_sq_add_lo_q;
  reg [1:0] fl_sq_add_k_q;
  reg [POW_W-1:0] fl_sq_pair_q;
  reg [POW_W-1:0] fl_sq_base_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fl_corr_add_q    <= 1'b0;
      fl_corr_add_im_q <= 1'b0;
      fl_corr_add_k_q  <= 2'd0;
      fl_pair_plus_q   <= {SEG_W{1'b0}};
      fl_pair_minus_q  <= {SEG_W{1'b0}};
      fl_sq_add_q      <= 1'b0;
      fl_sq_add_lo_q   <= 1'b0;
      fl_sq_add_k_q    <= 2'd0;
      fl_sq_pair_q     <= {POW_W{1'b0}};
      fl_sq_base_q     <= {POW_W{1'b0}};
    end else begin
      fl_corr_add_q <= fl_enable & fl_in_corr_out & fl_corr_out_op[0];
      fl_sq_add_q   <= fl_enable & fl_in_sq_out & fl_sq_out_second;
      if (fl_in_corr_out && fl_corr_out_op[0]) begin
        fl_corr_add_im_q <= fl_corr_out_op[1];
        fl_corr_add_k_q  <= fl_corr_out_k;
        fl_pair_plus_q   <= fl_pair_plus_r;
        fl_pair_minus_q  <= fl_pair_minus_r;
      end
      if (fl_in_sq_out && fl_sq_out_second) begin
        fl_sq_add_lo_q <= fl_sq_out_side;
        fl_sq_add_k_q  <= fl_sq_out_k;
        fl_sq_pair_q   <= fl_sq_pair;
        fl_sq_base_q   <= fl_sq_out_side ? fl_pow_lo_q[fl_sq_out_k] : fl_pow_up_q[fl_sq_out_k];
      end
    end
  end

  // normalization to 17 bits for the ratio test, one offset per slot
  wire [POW_W-1:0] fl_norm_up_src = fl_pow_up_q[fl_norm_k];
  wire [POW_W-1:0] fl_norm_lo_src = fl_pow_lo_q[fl_norm_k];
  wire [POW_W-1:0] fl_pow_or = fl_norm_up_src | fl_norm_lo_src;
  reg [5:0] fl_top;
  integer b;

  always @(*) begin
    fl_top = 6'd0;
    for (b = NORM_W; b < POW_W; b = b + 1) begin
      if (fl_pow_or[b]) begin
        fl_top = b[5:0] - NORM_W[5:0] + 6'd1;
      end
    end
  end

  function [NORM_W-1:0] fl_norm_bits;
    input [POW_W-1:0] power;
    input [5:0] shift;
    // verilator lint_off UNUSEDSIGNAL
    // the caller picks the shift so that the value fits 17 bits
    reg [POW_W-1:0] shifted;
    // verilator lint_on UNUSEDSIGNAL
    begin
      shifted = power >> shift;
      fl_norm_bits = shifted[NORM_W-1:0];
    end
  endfunction

  // up side stronger when 256 U > r L, low side when 256 L > r U
  wire [P_W-1:0] fl_cmp_scaled = fl_cmp_out_side ? {{(P_W - NORM_W - 8) {1'b0}}, fl_norm_lo_q[fl_cmp_out_k], 8'd0} :
      {{(P_W - NORM_W - 8) {1'b0}}, fl_norm_up_q[fl_cmp_out_k], 8'd0};
  wire fl_cmp_hit = ($signed(fl_cmp_scaled) > fl_prod);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < N; k = k + 1) begin
        fl_up_re_q[k]   <= {SEG_W{1'b0}};
        fl_up_im_q[k]   <= {SEG_W{1'b0}};
        fl_lo_re_q[k]   <= {SEG_W{1'b0}};
        fl_lo_im_q[k]   <= {SEG_W{1'b0}};
        fl_pow_up_q[k]  <= {POW_W{1'b0}};
        fl_pow_lo_q[k]  <= {POW_W{1'b0}};
        fl_norm_up_q[k] <= {NORM_W{1'b0}};
        fl_norm_lo_q[k] <= {NORM_W{1'b0}};
      end
      fl_held_q    <= {P_W{1'b0}};
      fl_flag_up_q <= {N{1'b0}};
      fl_flag_lo_q <= {N{1'b0}};
      fl_rank_lt_q <= {N_PAIR{1'b0}};
    end else if (!fl_enable) begin
      for (k = 0; k < N; k = k + 1) begin
        fl_up_re_q[k]  <= {SEG_W{1'b0}};
        fl_up_im_q[k]  <= {SEG_W{1'b0}};
        fl_lo_re_q[k]  <= {SEG_W{1'b0}};
        fl_lo_im_q[k]  <= {SEG_W{1'b0}};
        fl_pow_up_q[k] <= {POW_W{1'b0}};
        fl_pow_lo_q[k] <= {POW_W{1'b0}};
      end
      fl_flag_up_q <= {N{1'b0}};
      fl_flag_lo_q <= {N{1'b0}};
    end else begin
      // correlations: up = x e^-jp, low = x e^+jp
      if (fl_in_corr_out && !fl_corr_out_op[0]) begin
        fl_held_q <= fl_prod;
      end
      if (fl_corr_add_q) begin
        if (!fl_corr_add_im_q) begin
          fl_up_re_q[fl_corr_add_k_q] <= fl_up_re_q[fl_corr_add_k_q] + fl_pair_plus_q;
          fl_lo_re_q[fl_corr_add_k_q] <= fl_lo_re_q[fl_corr_add_k_q] + fl_pair_minus_q;
        end else begin
          fl_up_im_q[fl_corr_add_k_q] <= fl_up_im_q[fl_corr_add_k_q] + fl_pair_minus_q;
          fl_lo_im_q[fl_corr_add_k_q] <= fl_lo_im_q[fl_corr_add_k_q] + fl_pair_plus_q;
        end
      end

      // segment powers
      if (fl_in_sq_out && !fl_sq_out_second) begin
        fl_held_q <= fl_prod;
      end
      if (fl_sq_add_q) begin
        if (fl_sq_add_lo_q) begin
          fl_pow_lo_q[fl_sq_add_k_q] <= fl_sq_base_q + fl_sq_pair_q;
        end else begin
          fl_pow_up_q[fl_sq_add_k_q] <= fl_sq_base_q + fl_sq_pair_q;
        end
      end

      if (fl_at_clear) begin
        for (k = 0; k < N; k = k + 1) begin
          fl_up_re_q[k] <= {SEG_W{1'b0}};
          fl_up_im_q[k] <= {SEG_W{1'b0}};
          fl_lo_re_q[k] <= {SEG_W{1'b0}};
          fl_lo_im_q[k] <= {SEG_W{1'b0}};
        end
      end

      // decision
      if (fl_in_norm) begin
        fl_norm_up_q[fl_norm_k] <= fl_norm_bits(fl_norm_up_src, fl_top);
        fl_norm_lo_q[fl_norm_k] <= fl_norm_bits(fl_norm_lo_src, fl_top);
        fl_flag_up_q[fl_norm_k] <= 1'b0;
        fl_flag_lo_q[fl_norm_k] <= 1'b0;
      end
      if (fl_in_cmp_out) begin
        if (fl_cmp_out_side) begin
          fl_flag_lo_q[fl_cmp_out_k] <= fl_cmp_hit;
        end else begin
          fl_flag_up_q[fl_cmp_out_k] <= fl_cmp_hit;
        end
      end
      if (fl_in_rank_out) begin
        if (!fl_rank_out_second) begin
          fl_held_q <= fl_prod;
        end else begin
          fl_rank_lt_q[fl_rank_out_pair] <= (fl_held_q < fl_prod);
        end
      end
      if (fl_at_decide) begin
        for (k = 0; k < N; k = k + 1) begin
          fl_pow_up_q[k] <= {POW_W{1'b0}};
          fl_pow_lo_q[k] <= {POW_W{1'b0}};
        end
      end
    end
  end

  // The flagged offset with the largest side ratio wins, the lower index on a tie.
  reg fl_detect_q;
  reg fl_decided_q;
  reg [1:0] fl_index_q;
  reg fl_lower_q;
  reg [127:0] fl_power_q;
  reg fl_found;
  reg [1:0] fl_found_k;
  reg [N-1:0] fl_on;
  reg [N-1:0] fl_cand;
  reg [N-1:0] fl_wins;
  integer j;

  // ratio(k) beats ratio(j): strictly for a lower j, at least equal for a higher j
  function fl_beats;
    input [1:0] kk;
    input [1:0] jj;
    input [N_PAIR-1:0] lt;
    reg [1:0] low;
    reg [1:0] high;
    reg [2:0] pair;
    begin
      low = (kk < jj) ? kk : jj;
      high = (kk < jj) ? jj : kk;
      pair = (low == 2'd0) ? {1'b0, high} - 3'd1 : (low == 2'd1) ? {1'b0, high} + 3'd1 : 3'd5;
      fl_beats = (kk < jj) ? ~lt[pair] : lt[pair];
    end
  endfunction

  always @(*) begin
    for (k = 0; k < N; k = k + 1) begin
      fl_on[k]   = |fl_offsets[k*OFF_W+:OFF_W];
      fl_cand[k] = fl_on[k] & (fl_flag_up_q[k] | fl_flag_lo_q[k]);
    end
    for (k = 0; k < N; k = k + 1) begin
      fl_wins[k] = fl_cand[k];
      for (j = 0; j < N; j = j + 1) begin
        if (j != k && fl_cand[j] && !fl_beats(k[1:0], j[1:0], fl_rank_lt_q)) begin
          fl_wins[k] = 1'b0;
        end
      end
    end
    fl_found   = |fl_cand;
    fl_found_k = 2'd0;
    for (k = N - 1; k >= 0; k = k - 1) begin
      if (fl_wins[k]) begin
        fl_found_k = k[1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fl_detect_q  <= 1'b0;
      fl_decided_q <= 1'b0;
      fl_index_q   <= 2'd0;
      fl_lower_q   <= 1'b0;
      fl_power_q   <= 128'd0;
    end else begin
      fl_detect_q  <= 1'b0;
      fl_decided_q <= fl_at_decide;
      if (fl_at_decide) begin
        fl_detect_q <= fl_found;
        if (fl_found) begin
          fl_index_q <= fl_found_k;
          fl_lower_q <= (fl_norm_lo_q[fl_found_k] > fl_norm_up_q[fl_found_k]);
        end
        for (k = 0; k < N; k = k + 1) begin
          fl_power_q[32*k+:32] <= {fl_norm_lo_q[k][NORM_W-1:1], fl_norm_up_q[k][NORM_W-1:1]};
        end
      end
    end
  end

  assign fl_detect  = fl_detect_q;
  assign fl_decided = fl_decided_q;
  assign fl_index   = fl_index_q;
  assign fl_lower   = fl_lower_q;
  assign fl_power   = fl_power_q;

endmodule
