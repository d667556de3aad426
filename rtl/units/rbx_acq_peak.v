// Acquisition peak and noise-floor finder
//
// Bins arrive in order -412..412 during the last power pass. A five-bin window follows the stream, so
// each bin from -410 to 410 is judged as a peak candidate once its two right-hand neighbours have
// arrived, and the best candidate keeps the sum of its neighbourhood. The noise total is the sum of
// all 825 bins less that neighbourhood (820 bins). Detection then tests
// peak * 820 * 256 > threshold * noise total with a 16-step shift-and-add multiply, so no divide is needed.
module rbx_acq_peak (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        clear,
    input  wire        bin_valid,
    input  wire [ 9:0] bin_index,
    input  wire [31:0] bin_power,
    input  wire        stream_end,
    input  wire [15:0] threshold,
    output wire        decide_done,
    output wire        found,
    output wire [ 9:0] peak_bin,
    output wire [31:0] peak_power,
    output wire [41:0] noise_total
);

  // verilator lint_off UNUSEDPARAM
  // the include files define more names than this module uses
  `include "rbx_acq_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer POWER_W = 32;
  localparam integer TOTAL_W = 42;
  localparam integer NEIGH_W = 35;
  localparam integer LHS_W = 50;
  localparam integer PROD_W = TOTAL_W + RBX_ACQ_THRESH_W;

  localparam [2:0] ST_COLLECT = 3'd0;
  localparam [2:0] ST_DRAIN = 3'd1;
  localparam [2:0] ST_SETTLE = 3'd2;
  localparam [2:0] ST_MULTIPLY = 3'd3;
  localparam [2:0] ST_COMPARE = 3'd4;

  // window, newest in slot 0
  reg [POWER_W-1:0] win_q[0:4];
  reg [9:0] win_bin_q;
  reg [2:0] win_fill_q;
  reg win_new_q;
  reg [TOTAL_W-1:0] total_q;
  integer i;

  // running total of the bin powers, with a carry select above the power's own width
  wire [POWER_W:0] total_low = {1'b0, total_q[POWER_W-1:0]} + {1'b0, bin_power};
  wire [TOTAL_W-POWER_W-1:0] total_high_up = total_q[TOTAL_W-1:POWER_W] +
      {{(TOTAL_W - POWER_W - 1) {1'b0}}, 1'b1};
  wire [TOTAL_W-1:0] total_next = {
    total_low[POWER_W] ? total_high_up : total_q[TOTAL_W-1:POWER_W], total_low[POWER_W-1:0]
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < 5; i = i + 1) win_q[i] <= {POWER_W{1'b0}};
      win_bin_q  <= 10'd0;
      win_fill_q <= 3'd0;
      win_new_q  <= 1'b0;
      total_q    <= {TOTAL_W{1'b0}};
    end else if (clear) begin
      for (i = 0; i < 5; i = i + 1) win_q[i] <= {POWER_W{1'b0}};
      win_bin_q  <= 10'd0;
      win_fill_q <= 3'd0;
      win_new_q  <= 1'b0;
      total_q    <= {TOTAL_W{1'b0}};
    end else begin
      win_new_q <= bin_valid;
      if (bin_valid) begin
        win_q[0] <= bin_power;
        for (i = 1; i < 5; i = i + 1) win_q[i] <= win_q[i-1];
        win_bin_q <= bin_index;
        if (win_fill_q != 3'd5) begin
          win_fill_q <= win_fill_q + 3'd1;
        end
        total_q <= total_next;
      end
    end
  end

  // candidate is the window centre, two bins behind the newest
  wire cand_valid = win_new_q && (win_fill_q == 3'd5);
  wire [9:0] cand_bin = win_bin_q - 10'd2;
  wire [NEIGH_W-1:0] cand_neigh = {3'd0, win_q[0]} + {3'd0, win_q[1]} + {3'd0, win_q[2]} +
      {3'd0, win_q[3]} + {3'd0, win_q[4]};

  reg best_have_q;
  reg [POWER_W-1:0] best_power_q;
  reg [9:0] best_bin_q;
  reg [NEIGH_W-1:0] best_neigh_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_have_q  <= 1'b0;
      best_power_q <= {POWER_W{1'b0}};
      best_bin_q   <= 10'd0;
      best_neigh_q <= {NEIGH_W{1'b0}};
    end else if (clear) begin
      best_have_q  <= 1'b0;
      best_power_q <= {POWER_W{1'b0}};
      best_bin_q   <= 10'd0;
      best_neigh_q <= {NEIGH_W{1'b0}};
    end else if (cand_valid && (!best_have_q || (win_q[2] > best_power_q))) begin
      best_have_q  <= 1'b1;
      best_power_q <= win_q[2];
      best_bin_q   <= cand_bin;
      best_neigh_q <= cand_neigh;
    end
  end

  // decision sequence
  reg [2:0] dec_state_q;
  reg [3:0] dec_step_q;
  reg [PROD_W-1:0] dec_prod_q;
  reg dec_done_q;
  reg dec_found_q;
  reg [LHS_W-1:0] dec_lhs_q;

  // noise total less the peak's neighbourhood, with a carry select on the upper half
  localparam integer NOISE_LOW_W = TOTAL_W / 2;
  localparam integer NOISE_HIGH_W = TOTAL_W - NOISE_LOW_W;
  wire [TOTAL_W-1:0] dec_neigh_ext = {{(TOTAL_W - NEIGH_W) {1'b0}}, best_neigh_q};
  wire [NOISE_LOW_W:0] dec_noise_low = {1'b0, total_q[NOISE_LOW_W-1:0]} -
      {1'b0, dec_neigh_ext[NOISE_LOW_W-1:0]};
  wire [NOISE_HIGH_W-1:0] dec_noise_high = total_q[TOTAL_W-1:NOISE_LOW_W] -
      dec_neigh_ext[TOTAL_W-1:NOISE_LOW_W];
  wire [NOISE_HIGH_W-1:0] dec_noise_high_down = total_q[TOTAL_W-1:NOISE_LOW_W] -
      dec_neigh_ext[TOTAL_W-1:NOISE_LOW_W] - {{(NOISE_HIGH_W - 1) {1'b0}}, 1'b1};

  // The halves and the borrow are registered apart and the upper half is picked after them, so the
  // borrow does not reach the upper half in the clock that forms it.
  reg [NOISE_LOW_W-1:0] dec_noise_low_q;
  reg dec_noise_borrow_q;
  reg [NOISE_HIGH_W-1:0] dec_noise_high_q;
  reg [NOISE_HIGH_W-1:0] dec_noise_high_down_q;
  wire [TOTAL_W-1:0] dec_noise_total = {
    dec_noise_borrow_q ? dec_noise_high_down_q : dec_noise_high_q, dec_noise_low_q
  };

  // Shift and add from the low threshold bit up. Each step adds the noise total to the upper part
  // and shifts one product bit out into the lower part, so the adder is TOTAL_W bits wide. The
  // addend of each step is registered a clock ahead, and the adder is cut in three parts with a
  // carry select on the upper two. The product is zero before the first step, so that step loads
  // its addend without the adder, which leaves the clock after the noise total is registered free
  // to form the next addend.
  reg dec_take_q;
  reg [TOTAL_W-1:0] dec_addend_q;
  wire [TOTAL_W-1:0] dec_addend = dec_addend_q;
  wire [TOTAL_W-1:0] dec_first_addend = dec_take_q ? dec_noise_total : {TOTAL_W{1'b0}};
  wire [3:0] dec_step_next = dec_step_q + 4'd1;
  wire [TOTAL_W-1:0] dec_next_addend = threshold[dec_step_next] ? dec_noise_total : {TOTAL_W{1'b0}};
  wire [PROD_W-1:0] dec_prod_first = {1'b0, dec_first_addend, {(RBX_ACQ_THRESH_W - 1) {1'b0}}};
  wire [TOTAL_W-1:0] dec_upper = dec_prod_q[PROD_W-1:RBX_ACQ_THRESH_W];
  localparam integer SUM_A_W = TOTAL_W / 3;
  localparam integer SUM_B_W = SUM_A_W;
  localparam integer SUM_C_W = TOTAL_W - SUM_A_W - SUM_B_W;
  localparam integer SUM_B_LSB = SUM_A_W;
  localparam integer SUM_C_LSB = SUM_A_W + SUM_B_W;
  wire [SUM_A_W:0] dec_sum_a = {1'b0, dec_upper[SUM_A_W-1:0]} + {1'b0, dec_addend[SUM_A_W-1:0]};
  wire [SUM_B_W:0] dec_sum_b = {1'b0, dec_upper[SUM_B_LSB+:SUM_B_W]} +
      {1'b0, dec_addend[SUM_B_LSB+:SUM_B_W]};
  wire [SUM_B_W:0] dec_sum_b_up = {1'b0, dec_upper[SUM_B_LSB+:SUM_B_W]} +
      {1'b0, dec_addend[SUM_B_LSB+:SUM_B_W]} + {{SUM_B_W{1'b0}}, 1'b1};
  wire [SUM_C_W:0] dec_sum_c = {1'b0, dec_upper[SUM_C_LSB+:SUM_C_W]} +
      {1'b0, dec_addend[SUM_C_LSB+:SUM_C_W]};
  wire [SUM_C_W:0] dec_sum_c_up = {1'b0, dec_upper[SUM_C_LSB+:SUM_C_W]} +
      {1'b0, dec_addend[SUM_C_LSB+:SUM_C_W]} + {{SUM_C_W{1'b0}}, 1'b1};
  wire [SUM_B_W:0] dec_sum_b_pick = dec_sum_a[SUM_A_W] ? dec_sum_b_up : dec_sum_b;
  wire [TOTAL_W:0] dec_sum = {
    dec_sum_b_pick[SUM_B_W] ? dec_sum_c_up : dec_sum_c,
    dec_sum_b_pick[SUM_B_W-1:0],
    dec_sum_a[SUM_A_W-1:0]
  };
  wire [PROD_W-1:0] dec_prod_next = {dec_sum, dec_prod_q[RBX_ACQ_THRESH_W-1:1]};

  // Peak * 820 * 256, with 820 = 3 * 256 + 13 * 4, summed over three clocks. The best peak holds
  // still from the drain on, and the sum is taken at the second multiply step.
  reg [POWER_W+1:0] dec_peak3_q;
  reg [POWER_W+3:0] dec_peak12_q;
  reg [POWER_W-1:0] dec_peak1_q;
  reg [POWER_W+3:0] dec_peak13_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_peak3_q  <= {(POWER_W + 2) {1'b0}};
      dec_peak12_q <= {(POWER_W + 4) {1'b0}};
      dec_peak1_q  <= {POWER_W{1'b0}};
      dec_peak13_q <= {(POWER_W + 4) {1'b0}};
    end else begin
      dec_peak3_q  <= {1'b0, best_power_q, 1'b0} + {2'b00, best_power_q};
      dec_peak12_q <= {1'b0, best_power_q, 3'b000} + {2'b00, best_power_q, 2'b00};
      dec_peak1_q  <= best_power_q;
      dec_peak13_q <= dec_peak12_q + {4'b0000, dec_peak1_q};
    end
  end

  wire [LHS_W-1:0] dec_lhs = {{(LHS_W - POWER_W - 18) {1'b0}}, dec_peak3_q, 16'd0} +
      {{(LHS_W - POWER_W - 14) {1'b0}}, dec_peak13_q, 10'd0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_state_q <= ST_COLLECT;
      dec_step_q <= 4'd0;
      dec_noise_low_q <= {NOISE_LOW_W{1'b0}};
      dec_noise_borrow_q <= 1'b0;
      dec_noise_high_q <= {NOISE_HIGH_W{1'b0}};
      dec_noise_high_down_q <= {NOISE_HIGH_W{1'b0}};
      dec_addend_q <= {TOTAL_W{1'b0}};
      dec_prod_q <= {PROD_W{1'b0}};
      dec_done_q <= 1'b0;
      dec_found_q <= 1'b0;
      dec_lhs_q <= {LHS_W{1'b0}};
      dec_take_q <= 1'b0;
    end else begin
      dec_done_q <= 1'b0;
      if (clear) begin
        dec_state_q <= ST_COLLECT;
        dec_step_q  <= 4'd0;
      end else begin
        case (dec_state_q)
          ST_COLLECT: begin
            if (stream_end) begin
              dec_state_q <= ST_DRAIN;
            end
          end
          ST_DRAIN: begin
            // the last candidate lands in the best registers on this edge
            dec_state_q <= ST_SETTLE;
          end
          ST_SETTLE: begin
            dec_noise_low_q <= dec_noise_low[NOISE_LOW_W-1:0];
            dec_noise_borrow_q <= dec_noise_low[NOISE_LOW_W];
            dec_noise_high_q <= dec_noise_high;
            dec_noise_high_down_q <= dec_noise_high_down;
            dec_take_q <= threshold[0];
            dec_prod_q <= {PROD_W{1'b0}};
            dec_step_q <= 4'd0;
            dec_state_q <= ST_MULTIPLY;
          end
          ST_MULTIPLY: begin
            if (dec_step_q == 4'd1) dec_lhs_q <= dec_lhs;
            dec_prod_q   <= (dec_step_q == 4'd0) ? dec_prod_first : dec_prod_next;
            dec_step_q   <= dec_step_next;
            dec_addend_q <= dec_next_addend;
            if (dec_step_q == 4'd15) begin
              dec_state_q <= ST_COMPARE;
            end
          end
          ST_COMPARE: begin
            dec_found_q <= {{(PROD_W - LHS_W) {1'b0}}, dec_lhs_q} > dec_prod_q;
            dec_done_q  <= 1'b1;
            dec_state_q <= ST_COLLECT;
          end
          default: begin
            dec_state_q <= ST_COLLECT;
          end
        endcase
      end
    end
  end

  assign decide_done = dec_done_q;
  assign found = dec_found_q;
  assign peak_bin = best_bin_q;
  assign peak_power = best_power_q;
  assign noise_total = dec_noise_total;

endmodule
