// Cascade of up to six halfband decimators by two
//
// Stage s (0 to k-1) halves the rate of the stream it gets from stage s-1, and the output of stage
// k-1 leaves the unit; with k = 0 the input passes straight through. Every stage is the DDC's HB1
// (15 taps, four side coefficients) and keeps only its delay lines. One engine with one multiplier
// per rail computes the outputs: an even input sample marks its stage pending, and the engine
// takes the lowest pending stage, multiplies its four pre-added pairs on four clocks, adds the
// centre tap, rounds half to even and hands the result to the next stage. A change of k empties
// every stage and drops the work in flight. Input strobes must be at least eight clocks apart.
module rbx_sctc_hbcascade (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [ 2:0] hb_k,
    input  wire        in_valid,
    input  wire [17:0] in_i,
    input  wire [17:0] in_q,
    output wire        out_valid,
    output wire [17:0] out_i,
    output wire [17:0] out_q,
    output wire        out_sat
);

  // verilator lint_off UNUSEDPARAM
  // shared include, this module uses only some of its fields
  `include "rbx_sctc_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer W = RBX_SCTC_FILT_W;
  localparam integer STAGES = RBX_SCTC_K_MAX;
  localparam integer COUNT = RBX_SCTC_HB_COUNT;
  localparam integer TAPS_EVEN = 2 * COUNT;
  localparam integer PRE_W = W + 1;
  localparam integer PROD_W = PRE_W + RBX_SCTC_HB_COEF_W;
  localparam integer ACC_W = PROD_W + 2;
  localparam integer DROP = RBX_SCTC_HB_COEF_FRAC;
  localparam integer ROUND_W = ACC_W - DROP + 1;
  localparam integer MUL_STAGES = 3;
  localparam integer K_W = RBX_SCTC_K_W;
  localparam [1:0] SLOT_LAST = COUNT[1:0] - 2'd1;
  localparam [2:0] EVEN_LAST = TAPS_EVEN[2:0] - 3'd1;
  localparam signed [ROUND_W-1:0] OUT_MAX = (1 <<< (W - 1)) - 1;
  localparam signed [ROUND_W-1:0] OUT_MIN = -(1 <<< (W - 1));

  // a new k empties the cascade
  reg [K_W-1:0] hb_k_q;
  wire hb_clear = hb_k != hb_k_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hb_k_q <= {K_W{1'b0}};
    end else begin
      hb_k_q <= hb_k;
    end
  end

  // results handed from stage to stage
  reg hb_result_valid_q;
  reg [K_W-1:0] hb_result_stage_q;
  reg signed [W-1:0] hb_result_i_q;
  reg signed [W-1:0] hb_result_q_q;
  reg hb_result_sat_q;

  wire [K_W-1:0] hb_result_next = hb_result_stage_q + 1'b1;
  wire hb_result_on = hb_result_valid_q & ~hb_clear;

  // engine state
  reg hb_run_q;
  reg [K_W-1:0] hb_stage_q;
  reg [1:0] hb_slot_q;
  reg [STAGES-1:0] hb_pending_q;

  wire hb_free = ~hb_run_q | (hb_slot_q == SLOT_LAST);
  reg hb_start;
  reg [K_W-1:0] hb_start_stage;
  integer s;

  always @(*) begin
    hb_start = 1'b0;
    hb_start_stage = {K_W{1'b0}};
    for (s = STAGES - 1; s >= 0; s = s - 1) begin
      if (hb_pending_q[s]) begin
        hb_start = hb_free;
        hb_start_stage = s[K_W-1:0];
      end
    end
  end

  // stages
  wire [2:0] hb_near_index = {1'b0, hb_slot_q};
  wire [2:0] hb_far_index = EVEN_LAST - hb_near_index;
  wire [STAGES-1:0] hb_arrive_even;
  wire [STAGES*W-1:0] hb_near_i;
  wire [STAGES*W-1:0] hb_near_q;
  wire [STAGES*W-1:0] hb_far_i;
  wire [STAGES*W-1:0] hb_far_q;
  wire [STAGES*W-1:0] hb_centre_i;
  wire [STAGES*W-1:0] hb_centre_q;

  genvar stage;
  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
      wire hb_line_valid;
      wire [W-1:0] hb_line_i;
      wire [W-1:0] hb_line_q;

      if (stage == 0) begin : g_first
        assign hb_line_valid = in_valid & (hb_k_q != {K_W{1'b0}}) & ~hb_clear;
        assign hb_line_i = in_i;
        assign hb_line_q = in_q;
      end else begin : g_next
        assign hb_line_valid = hb_result_on & (hb_result_next == stage[K_W-1:0]) &
            (hb_result_next < hb_k_q);
        assign hb_line_i = hb_result_i_q;
        assign hb_line_q = hb_result_q_q;
      end

      // delay lines, newest sample in word 0
      reg [W-1:0] hb_line_even_i_q[0:TAPS_EVEN-1];
      reg [W-1:0] hb_line_even_q_q[0:TAPS_EVEN-1];
      reg [W-1:0] hb_line_odd_i_q[0:COUNT-1];
      reg [W-1:0] hb_line_odd_q_q[0:COUNT-1];
      reg [W-1:0] hb_line_centre_i_q;
      reg [W-1:0] hb_line_centre_q_q;
      reg hb_line_next_even_q;
      integer n;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          for (n = 0; n < TAPS_EVEN; n = n + 1) begin
            hb_line_even_i_q[n] <= {W{1'b0}};
            hb_line_even_q_q[n] <= {W{1'b0}};
          end
          for (n = 0; n < COUNT; n = n + 1) begin
            hb_line_odd_i_q[n] <= {W{1'b0}};
            hb_line_odd_q_q[n] <= {W{1'b0}};
          end
          hb_line_centre_i_q  <= {W{1'b0}};
          hb_line_centre_q_q  <= {W{1'b0}};
          hb_line_next_even_q <= 1'b1;
        end else if (hb_clear) begin
          for (n = 0; n < TAPS_EVEN; n = n + 1) begin
            hb_line_even_i_q[n] <= {W{1'b0}};
            hb_line_even_q_q[n] <= {W{1'b0}};
          end
          for (n = 0; n < COUNT; n = n + 1) begin
            hb_line_odd_i_q[n] <= {W{1'b0}};
            hb_line_odd_q_q[n] <= {W{1'b0}};
          end
          hb_line_centre_i_q  <= {W{1'b0}};
          hb_line_centre_q_q  <= {W{1'b0}};
          hb_line_next_even_q <= 1'b1;
        end else if (hb_line_valid) begin
          hb_line_next_even_q <= ~hb_line_next_even_q;
          if (hb_line_next_even_q) begin
            hb_line_even_i_q[0] <= hb_line_i;
            hb_line_even_q_q[0] <= hb_line_q;
            hb_line_centre_i_q  <= hb_line_odd_i_q[COUNT-1];
            hb_line_centre_q_q  <= hb_line_odd_q_q[COUNT-1];
            for (n = 1; n < TAPS_EVEN; n = n + 1) begin
              hb_line_even_i_q[n] <= hb_line_even_i_q[n-1];
              hb_line_even_q_q[n] <= hb_line_even_q_q[n-1];
            end
          end else begin
            hb_line_odd_i_q[0] <= hb_line_i;
            hb_line_odd_q_q[0] <= hb_line_q;
            for (n = 1; n < COUNT; n = n + 1) begin
              hb_line_odd_i_q[n] <= hb_line_odd_i_q[n-1];
              hb_line_odd_q_q[n] <= hb_line_odd_q_q[n-1];
            end
          end
        end
      end

      assign hb_arrive_even[stage] = hb_line_valid & hb_line_next_even_q;

      // pair of the current slot
      assign hb_near_i[stage*W+:W] = hb_line_even_i_q[hb_near_index];
      assign hb_near_q[stage*W+:W] = hb_line_even_q_q[hb_near_index];
      assign hb_far_i[stage*W+:W] = hb_line_even_i_q[hb_far_index];
      assign hb_far_q[stage*W+:W] = hb_line_even_q_q[hb_far_index];
      assign hb_centre_i[stage*W+:W] = hb_line_centre_i_q;
      assign hb_centre_q[stage*W+:W] = hb_line_centre_q_q;
    end
  endgenerate

  // schedule
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hb_run_q     <= 1'b0;
      hb_stage_q   <= {K_W{1'b0}};
      hb_slot_q    <= 2'd0;
      hb_pending_q <= {STAGES{1'b0}};
    end else if (hb_clear) begin
      hb_run_q     <= 1'b0;
      hb_stage_q   <= {K_W{1'b0}};
      hb_slot_q    <= 2'd0;
      hb_pending_q <= {STAGES{1'b0}};
    end else begin
      hb_pending_q <= (hb_pending_q & ~({{(STAGES - 1) {1'b0}}, hb_start} << hb_start_stage)) |
          hb_arrive_even;
      if (hb_start) begin
        hb_run_q   <= 1'b1;
        hb_stage_q <= hb_start_stage;
        hb_slot_q  <= 2'd0;
      end else if (hb_run_q) begin
        if (hb_slot_q == SLOT_LAST) begin
          hb_run_q <= 1'b0;
        end
        hb_slot_q <= hb_slot_q + 2'd1;
      end
    end
  end

  // operands of the stage in progress
  reg signed [W-1:0] hb_sel_near_i;
  reg signed [W-1:0] hb_sel_near_q;
  reg signed [W-1:0] hb_sel_far_i;
  reg signed [W-1:0] hb_sel_far_q;
  reg signed [W-1:0] hb_sel_centre_i;
  reg signed [W-1:0] hb_sel_centre_q;
  integer m;

  always @(*) begin
    hb_sel_near_i   = hb_near_i[W-1:0];
    hb_sel_near_q   = hb_near_q[W-1:0];
    hb_sel_far_i    = hb_far_i[W-1:0];
    hb_sel_far_q    = hb_far_q[W-1:0];
    hb_sel_centre_i = hb_centre_i[W-1:0];
    hb_sel_centre_q = hb_centre_q[W-1:0];
    for (m = 1; m < STAGES; m = m + 1) begin
      if (hb_stage_q == m[K_W-1:0]) begin
        hb_sel_near_i   = hb_near_i[m*W+:W];
        hb_sel_near_q   = hb_near_q[m*W+:W];
        hb_sel_far_i    = hb_far_i[m*W+:W];
        hb_sel_far_q    = hb_far_q[m*W+:W];
        hb_sel_centre_i = hb_centre_i[m*W+:W];
        hb_sel_centre_q = hb_centre_q[m*W+:W];
      end
    end
  end

  // The pre-add goes straight into the input registers of the multipliers.
  wire signed [PRE_W-1:0] hb_pre_i = {hb_sel_near_i[W-1], hb_sel_near_i} +
      {hb_sel_far_i[W-1], hb_sel_far_i};
  wire signed [PRE_W-1:0] hb_pre_q = {hb_sel_near_q[W-1], hb_sel_near_q} +
      {hb_sel_far_q[W-1], hb_sel_far_q};
  wire signed [RBX_SCTC_HB_COEF_W-1:0] hb_coef;

  rbx_ddc_hb_rom #(
      .FILTER(1)
  ) u_rom (
      .index({2'b00, hb_slot_q}),
      .coef (hb_coef)
  );

  // The centre sample is held from the first pair until its product, which comes before the
  // first pair of the next output because an output takes four clocks.
  reg signed [W-1:0] hb_centre_i_q;
  reg signed [W-1:0] hb_centre_q_q;
  reg [MUL_STAGES-1:0] hb_tag_valid_q;
  reg [MUL_STAGES-1:0] hb_tag_first_q;
  reg [MUL_STAGES-1:0] hb_tag_last_q;
  reg [K_W-1:0] hb_tag_stage_q[0:MUL_STAGES-1];
  wire hb_issue_first = hb_run_q & (hb_slot_q == 2'd0);
  integer t;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hb_centre_i_q  <= {W{1'b0}};
      hb_centre_q_q  <= {W{1'b0}};
      hb_tag_valid_q <= {MUL_STAGES{1'b0}};
      hb_tag_first_q <= {MUL_STAGES{1'b0}};
      hb_tag_last_q  <= {MUL_STAGES{1'b0}};
      for (t = 0; t < MUL_STAGES; t = t + 1) hb_tag_stage_q[t] <= {K_W{1'b0}};
    end else begin
      hb_tag_valid_q <= {hb_tag_valid_q[MUL_STAGES-2:0], hb_run_q} & {MUL_STAGES{~hb_clear}};
      hb_tag_first_q <= {hb_tag_first_q[MUL_STAGES-2:0], hb_issue_first};
      hb_tag_last_q <= {hb_tag_last_q[MUL_STAGES-2:0], hb_run_q & (hb_slot_q == SLOT_LAST)};
      hb_tag_stage_q[0] <= hb_stage_q;
      for (t = 1; t < MUL_STAGES; t = t + 1) hb_tag_stage_q[t] <= hb_tag_stage_q[t-1];
      if (hb_issue_first) begin
        hb_centre_i_q <= hb_sel_centre_i;
        hb_centre_q_q <= hb_sel_centre_q;
      end
    end
  end

  // one multiplier per rail; the tags above carry the valid
  // verilator lint_off PINCONNECTEMPTY
  wire signed [PROD_W-1:0] hb_prod_i;
  wire signed [PROD_W-1:0] hb_prod_q;

  rbx_mul #(
      .A_W   (PRE_W),
      .B_W   (RBX_SCTC_HB_COEF_W),
      .STAGES(MUL_STAGES)
  ) u_mul_i (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b0),
      .a        (hb_pre_i),
      .b        (hb_coef),
      .out_valid(),
      .p        (hb_prod_i)
  );

  rbx_mul #(
      .A_W   (PRE_W),
      .B_W   (RBX_SCTC_HB_COEF_W),
      .STAGES(MUL_STAGES)
  ) u_mul_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b0),
      .a        (hb_pre_q),
      .b        (hb_coef),
      .out_valid(),
      .p        (hb_prod_q)
  );
  // verilator lint_on PINCONNECTEMPTY

  // accumulate from the centre tap, one half times the centre sample
  wire hb_prod_valid = hb_tag_valid_q[MUL_STAGES-1] & ~hb_clear;
  wire hb_prod_first = hb_tag_first_q[MUL_STAGES-1];
  wire signed [ACC_W-1:0] hb_prod_i_ext = {{(ACC_W - PROD_W) {hb_prod_i[PROD_W-1]}}, hb_prod_i};
  wire signed [ACC_W-1:0] hb_prod_q_ext = {{(ACC_W - PROD_W) {hb_prod_q[PROD_W-1]}}, hb_prod_q};
  wire signed [ACC_W-1:0] hb_centre_i_ext = {
    {(ACC_W - W - DROP + 1) {hb_centre_i_q[W-1]}}, hb_centre_i_q, {(DROP - 1) {1'b0}}
  };
  wire signed [ACC_W-1:0] hb_centre_q_ext = {
    {(ACC_W - W - DROP + 1) {hb_centre_q_q[W-1]}}, hb_centre_q_q, {(DROP - 1) {1'b0}}
  };
  reg signed [ACC_W-1:0] hb_acc_i_q;
  reg signed [ACC_W-1:0] hb_acc_q_q;
  reg hb_done_q;
  reg [K_W-1:0] hb_done_stage_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hb_acc_i_q      <= {ACC_W{1'b0}};
      hb_acc_q_q      <= {ACC_W{1'b0}};
      hb_done_q       <= 1'b0;
      hb_done_stage_q <= {K_W{1'b0}};
    end else begin
      hb_done_q       <= hb_prod_valid & hb_tag_last_q[MUL_STAGES-1];
      hb_done_stage_q <= hb_tag_stage_q[MUL_STAGES-1];
      if (hb_prod_valid) begin
        hb_acc_i_q <= (hb_prod_first ? hb_centre_i_ext : hb_acc_i_q) + hb_prod_i_ext;
        hb_acc_q_q <= (hb_prod_first ? hb_centre_q_ext : hb_acc_q_q) + hb_prod_q_ext;
      end
    end
  end

  // round half to even, saturate
  wire hb_up_i = hb_acc_i_q[DROP-1] & ((|hb_acc_i_q[DROP-2:0]) | hb_acc_i_q[DROP]);
  wire hb_up_q = hb_acc_q_q[DROP-1] & ((|hb_acc_q_q[DROP-2:0]) | hb_acc_q_q[DROP]);
  wire signed [ROUND_W-1:0] hb_rounded_i = {hb_acc_i_q[ACC_W-1], hb_acc_i_q[ACC_W-1:DROP]} +
      {{(ROUND_W - 1) {1'b0}}, hb_up_i};
  wire signed [ROUND_W-1:0] hb_rounded_q = {hb_acc_q_q[ACC_W-1], hb_acc_q_q[ACC_W-1:DROP]} +
      {{(ROUND_W - 1) {1'b0}}, hb_up_q};
  wire hb_high_i = hb_rounded_i > OUT_MAX;
  wire hb_low_i = hb_rounded_i < OUT_MIN;
  wire hb_high_q = hb_rounded_q > OUT_MAX;
  wire hb_low_q = hb_rounded_q < OUT_MIN;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hb_result_valid_q <= 1'b0;
      hb_result_stage_q <= {K_W{1'b0}};
      hb_result_i_q     <= {W{1'b0}};
      hb_result_q_q     <= {W{1'b0}};
      hb_result_sat_q   <= 1'b0;
    end else begin
      hb_result_valid_q <= hb_done_q & ~hb_clear;
      if (hb_done_q) begin
        hb_result_stage_q <= hb_done_stage_q;
        hb_result_i_q <= hb_high_i ? OUT_MAX[W-1:0] : hb_low_i ? OUT_MIN[W-1:0] :
            hb_rounded_i[W-1:0];
        hb_result_q_q <= hb_high_q ? OUT_MAX[W-1:0] : hb_low_q ? OUT_MIN[W-1:0] :
            hb_rounded_q[W-1:0];
        hb_result_sat_q <= hb_high_i | hb_low_i | hb_high_q | hb_low_q;
      end
    end
  end

  // output of the last stage, or the input when k is 0
  reg hb_out_valid_q;
  reg [W-1:0] hb_out_i_q;
  reg [W-1:0] hb_out_q_q;
  reg hb_out_sat_q;
  wire hb_pass = in_valid & (hb_k_q == {K_W{1'b0}}) & ~hb_clear;
  wire hb_last = hb_result_on & (hb_result_next == hb_k_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hb_out_valid_q <= 1'b0;
      hb_out_i_q     <= {W{1'b0}};
      hb_out_q_q     <= {W{1'b0}};
      hb_out_sat_q   <= 1'b0;
    end else begin
      hb_out_valid_q <= hb_pass | hb_last;
      hb_out_sat_q   <= hb_result_on & hb_result_sat_q;
      if (hb_pass) begin
        hb_out_i_q <= in_i;
        hb_out_q_q <= in_q;
      end else if (hb_last) begin
        hb_out_i_q <= hb_result_i_q;
        hb_out_q_q <= hb_result_q_q;
      end
    end
  end

  assign out_valid = hb_out_valid_q;
  assign out_i = hb_out_i_q;
  assign out_q = hb_out_q_q;
  assign out_sat = hb_out_sat_q;

endmodule
