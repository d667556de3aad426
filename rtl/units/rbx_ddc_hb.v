// Halfband decimator by two on one shared multiplier, for one or two lanes (I and Q)
//
// Input samples alternate between an even and an odd delay line per lane, and the caller marks the
// even ones with in_even. Each even sample starts one output per lane. The COUNT symmetric pairs of
// the even line are pre-added and multiplied by the side coefficients, one pair per clock and lane
// after lane, and the centre tap (one half) of the odd line is added with the first product.
// LANES x COUNT must not exceed the clocks between even samples, which must be at least four, and
// with two lanes COUNT must be at least four, because the centre sample is held in one register from
// the first pre-add of a lane until its product.
module rbx_ddc_hb #(
    parameter integer FILTER = 1,
    parameter integer COUNT  = 4,
    parameter integer LANES  = 1,
    parameter integer IN_W   = 18,
    parameter integer OUT_W  = 18,
    parameter integer DROP   = 17
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   in_valid,
    input  wire                   in_even,
    input  wire [ LANES*IN_W-1:0] in_data,
    output wire                   out_valid,
    output wire [LANES*OUT_W-1:0] out_data,
    output wire                   out_sat
);

  localparam integer COEF_W = 18;
  localparam integer COEF_FRAC = 17;
  localparam integer PRE_W = IN_W + 1;
  localparam integer PROD_W = PRE_W + COEF_W;
  localparam integer ACC_W = PROD_W + 2;
  localparam integer ACC_LO_W = ACC_W / 2;
  localparam integer ACC_HI_W = ACC_W - ACC_LO_W;
  localparam integer MUL_STAGES = 3;
  localparam integer TAPS_EVEN = 2 * COUNT;
  localparam integer SLOT_W = 4;
  localparam [SLOT_W-1:0] SLOT_LAST = COUNT[SLOT_W-1:0] - 1'b1;
  localparam integer LANE_W = 1;
  localparam [LANE_W-1:0] LANE_LAST = LANES[LANE_W-1:0] - 1'b1;
  localparam integer ROUND_W = ACC_W - DROP + 1;
  localparam signed [ROUND_W-1:0] OUT_MAX = (1 <<< (OUT_W - 1)) - 1;
  localparam signed [ROUND_W-1:0] OUT_MIN = -(1 <<< (OUT_W - 1));

  wire              hb_start = in_valid && in_even;

  // pair schedule
  reg               hb_run_q;
  reg  [SLOT_W-1:0] hb_slot_q;
  reg  [LANE_W-1:0] hb_lane_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hb_run_q  <= 1'b0;
      hb_slot_q <= {SLOT_W{1'b0}};
      hb_lane_q <= {LANE_W{1'b0}};
    end else if (hb_start) begin
      hb_run_q  <= 1'b1;
      hb_slot_q <= {SLOT_W{1'b0}};
      hb_lane_q <= {LANE_W{1'b0}};
    end else if (hb_run_q) begin
      if (hb_slot_q == SLOT_LAST) begin
        hb_slot_q <= {SLOT_W{1'b0}};
        if (hb_lane_q == LANE_LAST) begin
          hb_run_q <= 1'b0;
        end else begin
          hb_lane_q <= hb_lane_q + 1'b1;
        end
      end else begin
        hb_slot_q <= hb_slot_q + 1'b1;
      end
    end
  end

  // delay lines per lane, newest sample in the low word
  wire [LANES*IN_W-1:0] hb_near_lanes;
  wire [LANES*IN_W-1:0] hb_far_lanes;
  wire [LANES*IN_W-1:0] hb_center_lanes;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      reg     [TAPS_EVEN*IN_W-1:0] hb_even_q;
      reg     [    COUNT*IN_W-1:0] hb_odd_q;
      reg     [          IN_W-1:0] hb_center_q;
      reg     [          IN_W-1:0] hb_lane_near;
      reg     [          IN_W-1:0] hb_lane_far;
      integer                      k;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          hb_even_q   <= {(TAPS_EVEN * IN_W) {1'b0}};
          hb_odd_q    <= {(COUNT * IN_W) {1'b0}};
          hb_center_q <= {IN_W{1'b0}};
        end else if (in_valid) begin
          if (!in_even) begin
            hb_odd_q <= {hb_odd_q[(COUNT-1)*IN_W-1:0], in_data[lane*IN_W+:IN_W]};
          end else begin
            hb_even_q   <= {hb_even_q[(TAPS_EVEN-1)*IN_W-1:0], in_data[lane*IN_W+:IN_W]};
            hb_center_q <= hb_odd_q[COUNT*IN_W-1-:IN_W];
          end
        end
      end

      // pair select, one compare per slot so no index leaves the line
      always @(*) begin
        hb_lane_near = {IN_W{1'b0}};
        hb_lane_far  = {IN_W{1'b0}};
        for (k = 0; k < COUNT; k = k + 1) begin
          if (hb_slot_q == k[SLOT_W-1:0]) begin
            hb_lane_near = hb_even_q[k*IN_W+:IN_W];
            hb_lane_far  = hb_even_q[(TAPS_EVEN-1-k)*IN_W+:IN_W];
          end
        end
      end

      assign hb_near_lanes[lane*IN_W+:IN_W]   = hb_lane_near;
      assign hb_far_lanes[lane*IN_W+:IN_W]    = hb_lane_far;
      assign hb_center_lanes[lane*IN_W+:IN_W] = hb_center_q;
    end
  endgenerate

  // lane select
  reg signed [IN_W-1:0] hb_near;
  reg signed [IN_W-1:0] hb_far;
  reg signed [IN_W-1:0] hb_center;
  integer j;

  always @(*) begin
    hb_near   = hb_near_lanes[IN_W-1:0];
    hb_far    = hb_far_lanes[IN_W-1:0];
    hb_center = hb_center_lanes[IN_W-1:0];
    for (j = 1; j < LANES; j = j + 1) begin
      if (hb_lane_q == j[LANE_W-1:0]) begin
        hb_near   = hb_near_lanes[j*IN_W+:IN_W];
        hb_far    = hb_far_lanes[j*IN_W+:IN_W];
        hb_center = hb_center_lanes[j*IN_W+:IN_W];
      end
    end
  end

  // The pre-add and the coefficient go straight into the multiplier's input registers, which
  // saves the clock that the split accumulator below needs to resolve its last carry.
  wire signed [ PRE_W-1:0] hb_pre = {hb_near[IN_W-1], hb_near} + {hb_far[IN_W-1], hb_far};
  wire signed [COEF_W-1:0] hb_coef;

  rbx_ddc_hb_rom #(
      .FILTER(FILTER)
  ) u_rom (
      .index(hb_slot_q),
      .coef (hb_coef)
  );

  reg signed [      IN_W-1:0] hb_center_pre_q;
  reg        [MUL_STAGES-1:0] hb_first_q;
  reg        [MUL_STAGES-1:0] hb_last_q;
  reg        [    LANE_W-1:0] hb_lane_tag_q   [0:MUL_STAGES-1];
  integer                     t;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hb_center_pre_q <= {IN_W{1'b0}};
      hb_first_q      <= {MUL_STAGES{1'b0}};
      hb_last_q       <= {MUL_STAGES{1'b0}};
      for (t = 0; t < MUL_STAGES; t = t + 1) hb_lane_tag_q[t] <= {LANE_W{1'b0}};
    end else begin
      hb_first_q       <= {hb_first_q[MUL_STAGES-2:0], hb_run_q && (hb_slot_q == {SLOT_W{1'b0}})};
      hb_last_q        <= {hb_last_q[MUL_STAGES-2:0], hb_run_q && (hb_slot_q == SLOT_LAST)};
      hb_lane_tag_q[0] <= hb_lane_q;
      for (t = 1; t < MUL_STAGES; t = t + 1) hb_lane_tag_q[t] <= hb_lane_tag_q[t-1];
      if (hb_run_q && (hb_slot_q == {SLOT_W{1'b0}})) begin
        hb_center_pre_q <= hb_center;
      end
    end
  end

  // multiply
  wire                     hb_prod_valid;
  wire signed [PROD_W-1:0] hb_prod;

  rbx_mul #(
      .A_W   (PRE_W),
      .B_W   (COEF_W),
      .STAGES(MUL_STAGES)
  ) u_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (hb_run_q),
      .a        (hb_pre),
      .b        (hb_coef),
      .out_valid(hb_prod_valid),
      .p        (hb_prod)
  );

  // Accumulate in two halves. The carry out of the low half enters the high half one clock later,
  // so no clock carries the full width. The first product of an output starts from the centre tap
  // and drops the carry left over from the previous output.
  wire hb_first = hb_first_q[MUL_STAGES-1];
  wire signed [ACC_W-1:0] hb_prod_ext = {{(ACC_W - PROD_W) {hb_prod[PROD_W-1]}}, hb_prod};
  wire signed [ACC_W-1:0] hb_center_ext = {
    {(ACC_W - IN_W - COEF_FRAC + 1) {hb_center_pre_q[IN_W-1]}},
    hb_center_pre_q,
    {(COEF_FRAC - 1) {1'b0}}
  };
  reg [ACC_LO_W-1:0] hb_acc_lo_q;
  reg [ACC_HI_W-1:0] hb_acc_hi_q;
  reg hb_carry_q;
  wire [ACC_W-1:0] hb_base = hb_first ? hb_center_ext : {hb_acc_hi_q, hb_acc_lo_q};
  wire [ACC_LO_W:0] hb_sum_lo = {1'b0, hb_prod_ext[ACC_LO_W-1:0]} + {1'b0, hb_base[ACC_LO_W-1:0]};
  wire [ACC_HI_W-1:0] hb_sum_hi = hb_prod_ext[ACC_W-1:ACC_LO_W] + hb_base[ACC_W-1:ACC_LO_W] +
      {{(ACC_HI_W - 1) {1'b0}}, hb_carry_q && !hb_first};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hb_acc_lo_q <= {ACC_LO_W{1'b0}};
      hb_acc_hi_q <= {ACC_HI_W{1'b0}};
      hb_carry_q  <= 1'b0;
    end else if (hb_prod_valid) begin
      hb_acc_lo_q <= hb_sum_lo[ACC_LO_W-1:0];
      hb_acc_hi_q <= hb_sum_hi;
      hb_carry_q  <= hb_sum_lo[ACC_LO_W];
    end
  end

  // last carry
  reg signed [ACC_W-1:0] hb_acc_q;
  reg hb_resolve_q;
  reg [LANE_W-1:0] hb_resolve_lane_q;
  reg hb_done_q;
  reg [LANE_W-1:0] hb_done_lane_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hb_acc_q          <= {ACC_W{1'b0}};
      hb_resolve_q      <= 1'b0;
      hb_resolve_lane_q <= {LANE_W{1'b0}};
      hb_done_q         <= 1'b0;
      hb_done_lane_q    <= {LANE_W{1'b0}};
    end else begin
      hb_resolve_q      <= hb_prod_valid && hb_last_q[MUL_STAGES-1];
      hb_resolve_lane_q <= hb_lane_tag_q[MUL_STAGES-1];
      hb_done_q         <= hb_resolve_q;
      hb_done_lane_q    <= hb_resolve_lane_q;
      if (hb_resolve_q) begin
        hb_acc_q <= {hb_acc_hi_q + {{(ACC_HI_W - 1) {1'b0}}, hb_carry_q}, hb_acc_lo_q};
      end
    end
  end

  // convergent rounding and saturation
  wire hb_round_up = hb_acc_q[DROP-1] && ((|hb_acc_q[DROP-2:0]) || hb_acc_q[DROP]);
  wire signed [ROUND_W-1:0] hb_rounded = {hb_acc_q[ACC_W-1], hb_acc_q[ACC_W-1:DROP]} +
      {{(ROUND_W - 1) {1'b0}}, hb_round_up};
  wire hb_high = hb_rounded > OUT_MAX;
  wire hb_low = hb_rounded < OUT_MIN;
  wire [OUT_W-1:0] hb_limited = hb_high ? OUT_MAX[OUT_W-1:0] :
      hb_low ? OUT_MIN[OUT_W-1:0] : hb_rounded[OUT_W-1:0];

  // lanes are collected and sent together
  reg [LANES*OUT_W-1:0] hb_stage_q;
  reg [LANES*OUT_W-1:0] hb_out_q;
  reg hb_stage_sat_q;
  reg hb_out_valid_q;
  reg hb_out_sat_q;
  wire [LANES*OUT_W-1:0] hb_stage_next;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_collect
      assign hb_stage_next[lane*OUT_W+:OUT_W] = (hb_done_lane_q == lane[LANE_W-1:0]) ?
          hb_limited : hb_stage_q[lane*OUT_W+:OUT_W];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hb_stage_q     <= {(LANES * OUT_W) {1'b0}};
      hb_out_q       <= {(LANES * OUT_W) {1'b0}};
      hb_stage_sat_q <= 1'b0;
      hb_out_valid_q <= 1'b0;
      hb_out_sat_q   <= 1'b0;
    end else begin
      hb_out_valid_q <= 1'b0;
      hb_out_sat_q   <= 1'b0;
      if (hb_done_q) begin
        hb_stage_q <= hb_stage_next;
        if (hb_done_lane_q == LANE_LAST) begin
          hb_out_q       <= hb_stage_next;
          hb_out_valid_q <= 1'b1;
          hb_out_sat_q   <= hb_stage_sat_q || hb_high || hb_low;
          hb_stage_sat_q <= 1'b0;
        end else begin
          hb_stage_sat_q <= hb_stage_sat_q || hb_high || hb_low;
        end
      end
    end
  end

  assign out_valid = hb_out_valid_q;
  assign out_data  = hb_out_q;
  assign out_sat   = hb_out_sat_q;

endmodule
