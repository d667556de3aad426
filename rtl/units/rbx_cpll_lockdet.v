// Carrier lock detector
//
// I and Q of the wipe-off output are summed coherently over 2^w samples (w at least 14, whatever
// the dump length), so ranging and subcarrier sidebands average out. Each window passes when
// I^2 - Q^2 exceeds a fraction c of I^2 + Q^2 and I^2 clears a floor set against the window's
// mean total power, which a second multiplier measures sample by sample. The tests run on one slow
// multiplier with no divide. Runs of passing and failing windows give lock and loss.
module rbx_cpll_lockdet (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        lock_enable,
    input  wire        lock_restart,
    input  wire        locked,
    input  wire        wo_valid,
    input  wire [15:0] wo_i,
    input  wire [15:0] wo_q,
    input  wire [ 4:0] lock_win_log2,
    input  wire [15:0] lock_frac,
    input  wire [15:0] lock_floor,
    input  wire [ 7:0] lock_count,
    input  wire [ 7:0] loss_count,
    output wire        lock_hit,
    output wire        loss_hit,
    output wire [15:0] lock_i,
    output wire [15:0] lock_q,
    output wire [ 7:0] pass_run,
    output wire [ 7:0] fail_run,
    output wire [23:0] window_power
);

  // verilator lint_off UNUSEDPARAM
  // shared include, this module uses only some of its fields
  `include "rbx_cpll_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer IQ_W = 16;
  localparam integer SUM_W = IQ_W + RBX_CPLL_LOCK_WIN_MAX;
  localparam integer COUNT_W = RBX_CPLL_LOCK_WIN_MAX;
  localparam integer MUL_A_W = 17;
  localparam integer MUL_B_W = 34;
  localparam integer P_W = MUL_A_W + MUL_B_W;
  localparam integer MUL_STAGES = 4;
  localparam signed [SUM_W-1:0] IQ_MAX = {{(SUM_W - IQ_W + 1) {1'b0}}, {(IQ_W - 1) {1'b1}}};
  localparam signed [SUM_W-1:0] IQ_MIN = {{(SUM_W - IQ_W + 1) {1'b1}}, {(IQ_W - 1) {1'b0}}};

  localparam [2:0] ST_SUM = 3'd0;
  localparam [2:0] ST_SQ_Q = 3'd1;
  localparam [2:0] ST_WAIT_SQ = 3'd2;
  localparam [2:0] ST_FRAC = 3'd3;
  localparam [2:0] ST_FLOOR = 3'd4;
  localparam [2:0] ST_WAIT_FRAC = 3'd5;
  localparam [2:0] ST_WAIT_FLOOR = 3'd6;

  localparam integer POWER_W = RBX_CPLL_POWER_W;
  localparam integer POWER_DROP = RBX_CPLL_POWER_DROP;
  localparam integer POWER_SUM_W = 2 * IQ_W - POWER_DROP + RBX_CPLL_LOCK_WIN_MAX;
  localparam integer POWER_LO_W = 2 * IQ_W - POWER_DROP;
  localparam integer POWER_HI_W = POWER_SUM_W - POWER_LO_W;
  localparam integer SQ_STAGES = 3;
  localparam integer CMP_W = 33 + RBX_CPLL_LOCK_WIN_MAX + 1;

  // window sums
  wire [4:0] lock_w_live = (lock_win_log2 < RBX_CPLL_LOCK_WIN_MIN[4:0]) ?
      RBX_CPLL_LOCK_WIN_MIN[4:0] : (lock_win_log2 > RBX_CPLL_LOCK_WIN_MAX[4:0]) ?
      RBX_CPLL_LOCK_WIN_MAX[4:0] : lock_win_log2;

  // The window length is registered. It changes on a dump boundary, which is a sample clock, so
  // the next sample already sees the new length.
  reg [4:0] lock_w;
  reg [COUNT_W-1:0] lock_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_w    <= RBX_CPLL_LOCK_WIN_MIN[4:0];
      lock_last <= {COUNT_W{1'b1}} >> (COUNT_W - RBX_CPLL_LOCK_WIN_MIN);
    end else begin
      lock_w    <= lock_w_live;
      lock_last <= ({{(COUNT_W - 1) {1'b0}}, 1'b1} << lock_w_live) - 1'b1;
    end
  end

  reg signed [SUM_W-1:0] lock_sum_i_q;
  reg signed [SUM_W-1:0] lock_sum_q_q;
  reg [COUNT_W-1:0] lock_count_q;
  wire signed [SUM_W-1:0] lock_next_i = lock_sum_i_q + {{(SUM_W - IQ_W) {wo_i[IQ_W-1]}}, wo_i};
  wire signed [SUM_W-1:0] lock_next_q = lock_sum_q_q + {{(SUM_W - IQ_W) {wo_q[IQ_W-1]}}, wo_q};
  wire lock_window_end = lock_enable & wo_valid & (lock_count_q >= lock_last);

  // Window mean, rounded half to even: the shifted sum and its rounding carry are registered,
  // and the next clock adds the carry and saturates. The shift is at least 14.
  function lock_round_carry;
    input signed [SUM_W-1:0] sum;
    input [4:0] shift;
    reg [SUM_W-1:0] below;
    begin
      below = sum & (({{(SUM_W - 1) {1'b0}}, 1'b1} << (shift - 5'd1)) - 1'b1);
      lock_round_carry = sum[{1'b0, shift-5'd1}] & ((|below) | sum[{1'b0, shift}]);
    end
  endfunction

  function [IQ_W-1:0] lock_clip;
    input signed [SUM_W-1:0] shifted;
    input carry;
    reg signed [SUM_W-1:0] value;
    begin
      value = shifted + $signed({{(SUM_W - 1) {1'b0}}, carry});
      if (value[SUM_W-1:IQ_W-1] == {(SUM_W - IQ_W + 1) {1'b0}} ||
          value[SUM_W-1:IQ_W-1] == {(SUM_W - IQ_W + 1) {1'b1}}) begin
        lock_clip = value[IQ_W-1:0];
      end else if (value[SUM_W-1]) begin
        lock_clip = IQ_MIN[IQ_W-1:0];
      end else begin
        lock_clip = IQ_MAX[IQ_W-1:0];
      end
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_sum_i_q <= {SUM_W{1'b0}};
      lock_sum_q_q <= {SUM_W{1'b0}};
      lock_count_q <= {COUNT_W{1'b0}};
    end else if (!lock_enable || lock_restart || lock_window_end) begin
      lock_sum_i_q <= {SUM_W{1'b0}};
      lock_sum_q_q <= {SUM_W{1'b0}};
      lock_count_q <= {COUNT_W{1'b0}};
    end else if (wo_valid) begin
      lock_sum_i_q <= lock_next_i;
      lock_sum_q_q <= lock_next_q;
      lock_count_q <= lock_count_q + 1'b1;
    end
  end

  // Total power: i^2 then q^2 of each sample on a multiplier of its own. Each product carries
  // its window-end tag, so the sum closes with the last sample of the I and Q window.
  reg lock_sq_second_q;
  reg signed [IQ_W-1:0] lock_wo_q_q;
  reg lock_sq_last_q;
  wire lock_sq_first = lock_enable & ~lock_restart & wo_valid;
  wire lock_sq_valid = lock_sq_first | lock_sq_second_q;
  wire signed [IQ_W-1:0] lock_sq_in = lock_sq_second_q ? lock_wo_q_q : wo_i;
  wire lock_sq_out_valid;
  // verilator lint_off UNUSEDSIGNAL
  // a square is never negative and its low bits are dropped
  wire signed [2*IQ_W-1:0] lock_sq_out;
  // verilator lint_on UNUSEDSIGNAL
  reg [SQ_STAGES-1:0] lock_sq_tag_q;
  reg [SQ_STAGES-1:0] lock_sq_live_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_sq_second_q <= 1'b0;
      lock_wo_q_q      <= {IQ_W{1'b0}};
      lock_sq_last_q   <= 1'b0;
      lock_sq_tag_q    <= {SQ_STAGES{1'b0}};
      lock_sq_live_q   <= {SQ_STAGES{1'b0}};
    end else begin
      lock_sq_second_q <= lock_sq_first;
      lock_sq_last_q   <= lock_window_end;
      if (lock_sq_first) begin
        lock_wo_q_q <= wo_q;
      end
      // the tag marks the q^2 product of the window's last sample
      lock_sq_tag_q <= {lock_sq_tag_q[SQ_STAGES-2:0], lock_sq_second_q & lock_sq_last_q};
      lock_sq_live_q <= {lock_sq_live_q[SQ_STAGES-2:0], lock_sq_valid} &
          {SQ_STAGES{lock_enable & ~lock_restart}};
    end
  end

  rbx_mul #(
      .A_W   (IQ_W),
      .B_W   (IQ_W),
      .STAGES(SQ_STAGES)
  ) u_sq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (lock_sq_valid),
      .a        (lock_sq_in),
      .b        (lock_sq_in),
      .out_valid(lock_sq_out_valid),
      .p        (lock_sq_out)
  );

  // Squares are truncated by 2^8 before they are summed. The sum is kept as a low word, its carry
  // and a high count that takes the carry one clock later, so no clock carries the full width. At
  // the close the parts are registered and joined in the next clock, then the mean follows.
  reg [POWER_LO_W-1:0] lock_power_lo_q;
  reg lock_power_carry_q;
  reg [POWER_HI_W-1:0] lock_power_hi_q;
  reg [POWER_LO_W-1:0] lock_power_end_lo_q;
  reg [POWER_HI_W-1:0] lock_power_end_hi_q;
  reg lock_power_end_q;
  reg [POWER_W-1:0] lock_power_q;
  reg lock_power_ready_q;
  wire lock_sq_take = lock_sq_out_valid & lock_sq_live_q[SQ_STAGES-1];
  wire lock_sq_close = lock_sq_take & lock_sq_tag_q[SQ_STAGES-1];
  wire [POWER_LO_W:0] lock_power_lo_next = {1'b0, lock_power_lo_q} +
      {1'b0, lock_sq_out[2*IQ_W-1:POWER_DROP]};
  wire [POWER_HI_W-1:0] lock_power_hi_next = lock_power_hi_q +
      {{(POWER_HI_W - 1) {1'b0}}, lock_power_carry_q};
  wire [POWER_SUM_W-1:0] lock_power_total = {lock_power_end_hi_q, lock_power_end_lo_q};
  // verilator lint_off UNUSEDSIGNAL
  // a mean of 2^w samples fits the power width
  wire [POWER_SUM_W-1:0] lock_power_mean = lock_power_total >> lock_w;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_power_lo_q     <= {POWER_LO_W{1'b0}};
      lock_power_carry_q  <= 1'b0;
      lock_power_hi_q     <= {POWER_HI_W{1'b0}};
      lock_power_end_lo_q <= {POWER_LO_W{1'b0}};
      lock_power_end_hi_q <= {POWER_HI_W{1'b0}};
      lock_power_end_q    <= 1'b0;
      lock_power_q        <= {POWER_W{1'b0}};
    end else if (!lock_enable || lock_restart) begin
      lock_power_lo_q    <= {POWER_LO_W{1'b0}};
      lock_power_carry_q <= 1'b0;
      lock_power_hi_q    <= {POWER_HI_W{1'b0}};
      lock_power_end_q   <= 1'b0;
    end else begin
      lock_power_end_q <= lock_sq_close;
      if (lock_power_end_q) begin
        lock_power_q <= lock_power_mean[POWER_W-1:0];
      end
      if (lock_sq_close) begin
        // the last carry joins the high count, which the join then completes
        lock_power_end_lo_q <= lock_power_lo_next[POWER_LO_W-1:0];
        lock_power_end_hi_q <= lock_power_hi_next +
            {{(POWER_HI_W - 1) {1'b0}}, lock_power_lo_next[POWER_LO_W]};
        lock_power_lo_q <= {POWER_LO_W{1'b0}};
        lock_power_carry_q <= 1'b0;
        lock_power_hi_q <= {POWER_HI_W{1'b0}};
      end else begin
        lock_power_hi_q <= lock_power_hi_next;
        if (lock_sq_take) begin
          lock_power_lo_q    <= lock_power_lo_next[POWER_LO_W-1:0];
          lock_power_carry_q <= lock_power_lo_next[POWER_LO_W];
        end else begin
          lock_power_carry_q <= 1'b0;
        end
      end
    end
  end

  reg [2:0] lock_state_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_power_ready_q <= 1'b0;
    end else if (!lock_enable || lock_restart) begin
      lock_power_ready_q <= 1'b0;
    end else if (lock_power_end_q) begin
      lock_power_ready_q <= 1'b1;
    end else if (lock_state_q == ST_FLOOR) begin
      lock_power_ready_q <= 1'b0;
    end
  end

  // test on one multiplier: I^2, Q^2, c (I^2 + Q^2), then FLOOR P
  reg signed [IQ_W-1:0] lock_i_q;
  reg signed [IQ_W-1:0] lock_q_q;
  reg [32:0] lock_i2_q;
  reg [32:0] lock_q2_q;
  reg lock_sq_index_q;
  reg lock_pass_q;
  reg lock_coherent_q;
  reg lock_frac_seen_q;
  reg lock_decide_q;
  reg lock_mean_q;
  reg signed [SUM_W-1:0] lock_win_i_q;
  reg signed [SUM_W-1:0] lock_win_q_q;
  reg lock_clip_q;
  reg lock_carry_i_q;
  reg lock_carry_q_q;

  reg lock_mul_valid;
  reg signed [MUL_A_W-1:0] lock_mul_a;
  reg signed [MUL_B_W-1:0] lock_mul_b;
  wire lock_prod_valid;
  wire signed [P_W-1:0] lock_prod;
  wire [32:0] lock_power = lock_i2_q + lock_q2_q;
  wire signed [P_W-1:0] lock_diff = {{(P_W - 33 - 16) {1'b0}}, lock_i2_q, 16'd0} -
      {{(P_W - 33 - 16) {1'b0}}, lock_q2_q, 16'd0};

  // floor: I^2 2^w against FLOOR P, with P in units of 2^8
  wire [CMP_W-1:0] lock_i2_scaled = {{(CMP_W - 33) {1'b0}}, lock_i2_q} << lock_w;
  wire [CMP_W-1:0] lock_floor_prod = {{(CMP_W - P_W) {1'b0}}, lock_prod};

  always @(*) begin
    lock_mul_valid = 1'b0;
    lock_mul_a = {lock_i_q[IQ_W-1], lock_i_q};
    lock_mul_b = {{(MUL_B_W - IQ_W) {lock_i_q[IQ_W-1]}}, lock_i_q};
    case (lock_state_q)
      ST_SQ_Q: begin
        lock_mul_valid = 1'b1;
        lock_mul_a = {lock_q_q[IQ_W-1], lock_q_q};
        lock_mul_b = {{(MUL_B_W - IQ_W) {lock_q_q[IQ_W-1]}}, lock_q_q};
      end
      ST_FRAC: begin
        lock_mul_valid = 1'b1;
        lock_mul_a = {1'b0, lock_frac};
        lock_mul_b = {1'b0, lock_power};
      end
      ST_FLOOR: begin
        lock_mul_valid = lock_power_ready_q;
        lock_mul_a = {1'b0, lock_floor};
        lock_mul_b = {{(MUL_B_W - POWER_W) {1'b0}}, lock_power_q};
      end
      default: begin
        lock_mul_valid = (lock_state_q == ST_SUM) & lock_decide_q;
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
      .in_valid (lock_mul_valid),
      .a        (lock_mul_a),
      .b        (lock_mul_b),
      .out_valid(lock_prod_valid),
      .p        (lock_prod)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_state_q     <= ST_SUM;
      lock_i_q         <= {IQ_W{1'b0}};
      lock_q_q         <= {IQ_W{1'b0}};
      lock_i2_q        <= 33'd0;
      lock_q2_q        <= 33'd0;
      lock_sq_index_q  <= 1'b0;
      lock_pass_q      <= 1'b0;
      lock_coherent_q  <= 1'b0;
      lock_frac_seen_q <= 1'b0;
      lock_decide_q    <= 1'b0;
      lock_mean_q      <= 1'b0;
      lock_win_i_q     <= {SUM_W{1'b0}};
      lock_win_q_q     <= {SUM_W{1'b0}};
      lock_clip_q      <= 1'b0;
      lock_carry_i_q   <= 1'b0;
      lock_carry_q_q   <= 1'b0;
    end else begin
      lock_pass_q <= 1'b0;
      if (!lock_enable || lock_restart) begin
        lock_state_q  <= ST_SUM;
        lock_decide_q <= 1'b0;
        lock_mean_q   <= 1'b0;
        lock_clip_q   <= 1'b0;
      end else begin
        case (lock_state_q)
          ST_SUM: begin
            if (lock_decide_q) begin
              lock_decide_q   <= 1'b0;
              lock_sq_index_q <= 1'b0;
              lock_state_q    <= ST_SQ_Q;
            end else if (lock_clip_q) begin
              lock_i_q      <= lock_clip(lock_win_i_q, lock_carry_i_q);
              lock_q_q      <= lock_clip(lock_win_q_q, lock_carry_q_q);
              lock_clip_q   <= 1'b0;
              lock_decide_q <= 1'b1;
            end else if (lock_mean_q) begin
              // the window sums are registered first, then rounded, then saturated
              lock_win_i_q <= lock_win_i_q >>> lock_w;
              lock_win_q_q <= lock_win_q_q >>> lock_w;
              lock_carry_i_q <= lock_round_carry(lock_win_i_q, lock_w);
              lock_carry_q_q <= lock_round_carry(lock_win_q_q, lock_w);
              lock_mean_q <= 1'b0;
              lock_clip_q <= 1'b1;
            end else if (lock_window_end) begin
              lock_win_i_q <= lock_next_i;
              lock_win_q_q <= lock_next_q;
              lock_mean_q  <= 1'b1;
            end
          end
          ST_SQ_Q: lock_state_q <= ST_WAIT_SQ;
          ST_WAIT_SQ: begin
            if (lock_prod_valid) begin
              lock_sq_index_q <= 1'b1;
              if (!lock_sq_index_q) begin
                lock_i2_q <= lock_prod[32:0];
              end else begin
                lock_q2_q    <= lock_prod[32:0];
                lock_state_q <= ST_FRAC;
              end
            end
          end
          ST_FRAC: begin
            lock_frac_seen_q <= 1'b0;
            lock_state_q     <= ST_FLOOR;
          end
          // the window's power closes a few clocks after its last sample
          ST_FLOOR: begin
            if (lock_prod_valid) begin
              lock_coherent_q  <= (lock_diff > lock_prod);
              lock_frac_seen_q <= 1'b1;
            end
            if (lock_power_ready_q) begin
              lock_state_q <= lock_frac_seen_q | lock_prod_valid ? ST_WAIT_FLOOR : ST_WAIT_FRAC;
            end
          end
          ST_WAIT_FRAC: begin
            if (lock_prod_valid) begin
              lock_coherent_q <= (lock_diff > lock_prod);
              lock_state_q    <= ST_WAIT_FLOOR;
            end
          end
          ST_WAIT_FLOOR: begin
            if (lock_prod_valid) begin
              lock_pass_q  <= lock_coherent_q & (lock_i2_scaled > lock_floor_prod);
              lock_state_q <= ST_SUM;
            end
          end
          default: lock_state_q <= ST_SUM;
        endcase
      end
    end
  end

  // decision strobe, in the clock where lock_pass_q holds the result
  reg lock_result_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_result_q <= 1'b0;
    end else begin
      lock_result_q <= lock_enable & ~lock_restart & (lock_state_q == ST_WAIT_FLOOR) &
          lock_prod_valid;
    end
  end

  // runs of passing and failing windows
  reg [7:0] lock_pass_run_q;
  reg [7:0] lock_fail_run_q;
  reg lock_hit_q;
  reg loss_hit_q;
  wire [7:0] lock_need = (lock_count == 8'd0) ? 8'd1 : lock_count;
  wire [7:0] loss_need = (loss_count == 8'd0) ? 8'd1 : loss_count;
  wire [7:0] lock_pass_next = (lock_pass_run_q == 8'hFF) ? 8'hFF : lock_pass_run_q + 8'd1;
  wire [7:0] lock_fail_next = (lock_fail_run_q == 8'hFF) ? 8'hFF : lock_fail_run_q + 8'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_pass_run_q <= 8'd0;
      lock_fail_run_q <= 8'd0;
      lock_hit_q      <= 1'b0;
      loss_hit_q      <= 1'b0;
    end else begin
      lock_hit_q <= 1'b0;
      loss_hit_q <= 1'b0;
      if (!lock_enable || lock_restart) begin
        lock_pass_run_q <= 8'd0;
        lock_fail_run_q <= 8'd0;
      end else if (lock_result_q) begin
        if (lock_pass_q) begin
          lock_pass_run_q <= lock_pass_next;
          lock_fail_run_q <= 8'd0;
          lock_hit_q      <= ~locked & (lock_pass_next >= lock_need);
        end else begin
          lock_fail_run_q <= lock_fail_next;
          lock_pass_run_q <= 8'd0;
          loss_hit_q      <= locked & (lock_fail_next >= loss_need);
        end
      end
    end
  end

  assign lock_hit = lock_hit_q;
  assign loss_hit = loss_hit_q;
  assign lock_i = lock_i_q;
  assign lock_q = lock_q_q;
  assign pass_run = lock_pass_run_q;
  assign fail_run = lock_fail_run_q;
  assign window_power = lock_power_q;

endmodule
