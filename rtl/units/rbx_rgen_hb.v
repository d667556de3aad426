// Halfband interpolator or decimator by 2 on one rail, time-shared on one multiplier
//
// The nonzero arm of the halfband is symmetric, so each of its COUNT coefficients multiplies a
// pre-added pair, one slot a clock. An arm is computed every COUNT clocks, on each input when
// interpolating and on every second input when decimating. The centre tap is a half, so it needs
// no multiply. Every output leaves a fixed number of clocks after the input that started it.
module rbx_rgen_hb #(
    parameter integer                    INTERP   = 1,
    parameter integer                    COUNT    = 8,
    parameter integer                    IN_W     = 16,
    parameter integer                    OUT_W    = 18,
    parameter integer                    OUT_FRAC = 1,
    parameter integer                    COEF_W   = 18,
    parameter integer                    COEF_FRAC = 17,
    parameter        [COUNT*COEF_W-1:0] COEFS    = {COUNT * COEF_W{1'b0}}
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    enable,
    input  wire                    in_valid,
    input  wire signed [ IN_W-1:0] in_data,
    output wire                    out_valid,
    output wire signed [OUT_W-1:0] out_data
);

  localparam integer TAPS = 2 * COUNT;
  localparam integer SLOT_W = $clog2(COUNT);
  localparam [SLOT_W-1:0] SLOT_LAST = COUNT[SLOT_W-1:0] - 1'b1;
  localparam integer PRE_W = IN_W + 1;
  localparam integer PROD_W = PRE_W + COEF_W;
  localparam integer ACC_W = PROD_W + SLOT_W + 2;
  localparam integer CENTER_SHIFT = COEF_FRAC - 1;
  localparam integer DROP = (INTERP != 0) ? COEF_FRAC - 1 - OUT_FRAC : COEF_FRAC - OUT_FRAC;
  localparam integer MUL_STAGES = 3;
  localparam integer HALF = COUNT / 2;

  // arm delay line, and the odd samples that feed the centre tap when decimating
  reg signed [IN_W-1:0] hb_tap_q[0:TAPS-1];
  reg signed [IN_W-1:0] hb_odd_q[0:COUNT-1];
  reg hb_pair_q;
  integer k;

  wire hb_take = in_valid && ((INTERP != 0) || hb_pair_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < TAPS; k = k + 1) hb_tap_q[k] <= {IN_W{1'b0}};
      for (k = 0; k < COUNT; k = k + 1) hb_odd_q[k] <= {IN_W{1'b0}};
      hb_pair_q <= 1'b0;
    end else if (!enable) begin
      for (k = 0; k < TAPS; k = k + 1) hb_tap_q[k] <= {IN_W{1'b0}};
      for (k = 0; k < COUNT; k = k + 1) hb_odd_q[k] <= {IN_W{1'b0}};
      hb_pair_q <= 1'b0;
    end else if (in_valid) begin
      hb_pair_q <= !hb_pair_q;
      if (hb_take) begin
        hb_tap_q[0] <= in_data;
        for (k = 1; k < TAPS; k = k + 1) hb_tap_q[k] <= hb_tap_q[k-1];
      end else begin
        hb_odd_q[0] <= in_data;
        for (k = 1; k < COUNT; k = k + 1) hb_odd_q[k] <= hb_odd_q[k-1];
      end
    end
  end

  // Centre sample of each arm, taken as the arm starts. Interpolating it is the middle of the
  // arm's own line, decimating it is the oldest odd sample.
  wire signed [IN_W-1:0] hb_center_in = (INTERP != 0) ? hb_tap_q[COUNT-2] : hb_odd_q[COUNT-1];

  // slot schedule
  reg [SLOT_W-1:0] hb_slot_q;
  reg hb_busy_q;
  reg signed [IN_W-1:0] hb_center_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hb_slot_q <= {SLOT_W{1'b0}};
      hb_busy_q <= 1'b0;
      hb_center_q <= {IN_W{1'b0}};
    end else if (!enable) begin
      hb_slot_q <= {SLOT_W{1'b0}};
      hb_busy_q <= 1'b0;
      hb_center_q <= {IN_W{1'b0}};
    end else if (hb_take) begin
      hb_slot_q <= {SLOT_W{1'b0}};
      hb_busy_q <= 1'b1;
      hb_center_q <= hb_center_in;
    end else if (hb_busy_q) begin
      hb_slot_q <= hb_slot_q + 1'b1;
      if (hb_slot_q == SLOT_LAST) hb_busy_q <= 1'b0;
    end
  end

  // pre-added pair and coefficient of the slot
  reg signed [IN_W-1:0] hb_near;
  reg signed [IN_W-1:0] hb_far;
  reg signed [COEF_W-1:0] hb_coef;
  integer j;

  always @(*) begin
    hb_near = {IN_W{1'b0}};
    hb_far  = {IN_W{1'b0}};
    hb_coef = {COEF_W{1'b0}};
    for (j = 0; j < COUNT; j = j + 1) begin
      if (hb_slot_q == j[SLOT_W-1:0]) begin
        hb_near = hb_tap_q[j];
        hb_far  = hb_tap_q[TAPS-1-j];
        hb_coef = COEFS[COEF_W*j+:COEF_W];
      end
    end
  end

  wire signed [PRE_W-1:0] hb_pair = {hb_near[IN_W-1], hb_near} + {hb_far[IN_W-1], hb_far};
  wire hb_prod_valid;
  wire signed [PROD_W-1:0] hb_prod;

  rbx_mul #(
      .A_W   (PRE_W),
      .B_W   (COEF_W),
      .STAGES(MUL_STAGES)
  ) u_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (hb_busy_q),
      .a        (hb_pair),
      .b        (hb_coef),
      .out_valid(hb_prod_valid),
      .p        (hb_prod)
  );

  // slot number along the multiplier
  reg [SLOT_W*MUL_STAGES-1:0] hb_slot_d;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hb_slot_d <= {SLOT_W * MUL_STAGES{1'b0}};
    end else begin
      hb_slot_d <= {hb_slot_d[SLOT_W*(MUL_STAGES-1)-1:0], hb_slot_q};
    end
  end

  wire [SLOT_W-1:0] hb_prod_slot = hb_slot_d[SLOT_W*MUL_STAGES-1-:SLOT_W];

  // Accumulate. A decimator's sum starts from its centre sample times a half. The centre sample
  // is copied along with the arm, because the next arm takes its own before this one is sent.
  wire signed [ACC_W-1:0] hb_prod_ext = {{(ACC_W - PROD_W) {hb_prod[PROD_W-1]}}, hb_prod};
  wire signed [ACC_W-1:0] hb_center_ext = {
    {(ACC_W - IN_W - CENTER_SHIFT) {hb_center_q[IN_W-1]}}, hb_center_q, {CENTER_SHIFT{1'b0}}
  };
  wire signed [ACC_W-1:0] hb_acc_start = (INTERP != 0) ? {ACC_W{1'b0}} : hb_center_ext;
  wire hb_first = hb_prod_slot == {SLOT_W{1'b0}};

  // The sum is kept in two halves. The carry out of the low half enters the high half one clock
  // later, and the last one is added as the sum is taken, so no carry runs the full width.
  localparam integer ACC_LO_W = ACC_W / 2;
  localparam integer ACC_HI_W = ACC_W - ACC_LO_W;

  reg [ACC_LO_W-1:0] hb_acc_lo_q;
  reg [ACC_HI_W-1:0] hb_acc_hi_q;
  reg hb_carry_q;
  reg signed [ACC_W-1:0] hb_acc_center_q;
  reg hb_acc_done_q;
  wire [ACC_W-1:0] hb_acc_base = hb_first ? hb_acc_start : {hb_acc_hi_q, hb_acc_lo_q};
  wire [ACC_LO_W:0] hb_sum_lo = {1'b0, hb_prod_ext[ACC_LO_W-1:0]} +
      {1'b0, hb_acc_base[ACC_LO_W-1:0]};
  wire [ACC_HI_W-1:0] hb_sum_hi = hb_prod_ext[ACC_W-1:ACC_LO_W] + hb_acc_base[ACC_W-1:ACC_LO_W] +
      {{(ACC_HI_W - 1) {1'b0}}, hb_carry_q & !hb_first};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hb_acc_lo_q <= {ACC_LO_W{1'b0}};
      hb_acc_hi_q <= {ACC_HI_W{1'b0}};
      hb_carry_q <= 1'b0;
      hb_acc_center_q <= {ACC_W{1'b0}};
      hb_acc_done_q <= 1'b0;
    end else if (!enable) begin
      hb_acc_lo_q <= {ACC_LO_W{1'b0}};
      hb_acc_hi_q <= {ACC_HI_W{1'b0}};
      hb_carry_q <= 1'b0;
      hb_acc_center_q <= {ACC_W{1'b0}};
      hb_acc_done_q <= 1'b0;
    end else begin
      hb_acc_done_q <= hb_prod_valid && hb_prod_slot == SLOT_LAST;
      if (hb_prod_valid) begin
        hb_acc_lo_q <= hb_sum_lo[ACC_LO_W-1:0];
        hb_acc_hi_q <= hb_sum_hi;
        hb_carry_q  <= hb_sum_lo[ACC_LO_W];
        if (hb_first) hb_acc_center_q <= hb_center_ext;
      end
    end
  end

  // Sum to round. An interpolator sends the arm first and its centre sample half a period later,
  // both scaled by two for the zero stuffing.
  reg signed [ACC_W-1:0] hb_sum_q;
  reg signed [ACC_W-1:0] hb_next_q;
  reg hb_sum_valid_q;
  reg [HALF-1:0] hb_wait_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hb_sum_q <= {ACC_W{1'b0}};
      hb_next_q <= {ACC_W{1'b0}};
      hb_sum_valid_q <= 1'b0;
      hb_wait_q <= {HALF{1'b0}};
    end else if (!enable) begin
      hb_sum_q <= {ACC_W{1'b0}};
      hb_next_q <= {ACC_W{1'b0}};
      hb_sum_valid_q <= 1'b0;
      hb_wait_q <= {HALF{1'b0}};
    end else begin
      hb_wait_q <= (INTERP != 0) ? {hb_wait_q[HALF-2:0], hb_acc_done_q} : {HALF{1'b0}};
      hb_sum_valid_q <= hb_acc_done_q || hb_wait_q[HALF-1];
      if (hb_acc_done_q) begin
        hb_sum_q  <= {hb_acc_hi_q + {{(ACC_HI_W - 1) {1'b0}}, hb_carry_q}, hb_acc_lo_q};
        hb_next_q <= hb_acc_center_q;
      end else if (hb_wait_q[HALF-1]) begin
        hb_sum_q <= hb_next_q;
      end
    end
  end

  // round half to even; a decimated phase keeps only its low bits, which wrap as a phase does
  // verilator lint_off UNUSEDSIGNAL
  // the bits below the rounding point and above the output are dropped
  wire signed [ACC_W-1:0] hb_round = hb_sum_q + $signed(
      {{(ACC_W - DROP) {1'b0}}, 1'b0, {(DROP - 1) {1'b1}}}
  ) + $signed(
      {{(ACC_W - 1) {1'b0}}, hb_sum_q[DROP]}
  );
  // verilator lint_on UNUSEDSIGNAL
  reg signed [OUT_W-1:0] hb_out_q;
  reg hb_out_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hb_out_q <= {OUT_W{1'b0}};
      hb_out_valid_q <= 1'b0;
    end else if (!enable) begin
      hb_out_q <= {OUT_W{1'b0}};
      hb_out_valid_q <= 1'b0;
    end else begin
      hb_out_valid_q <= hb_sum_valid_q;
      if (hb_sum_valid_q) hb_out_q <= hb_round[DROP+:OUT_W];
    end
  end

  assign out_valid = hb_out_valid_q;
  assign out_data = hb_out_q;

endmodule
