// Carrier amplitude estimate and its reciprocal
//
// I of every dump drives a one-pole filter whose output, clamped from below by the floor, is the
// amplitude A. A is normalized by its leading zeros n and a free-running sequential divider forms
// R = 2^47 / (A 2^n), so the loop filter gets Q / A as Q R 2^(n-31) with one multiply. A new floor
// restarts the divider, and R counts as valid only once a division with that floor is done.
module rbx_cpll_det (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        dump_valid,
    input  wire [23:0] dump_i,
    input  wire [ 3:0] amp_shift,
    input  wire [23:0] amp_floor,
    output wire [23:0] amp,
    output wire [24:0] recip,
    output wire [ 4:0] recip_norm,
    output wire        recip_valid
);

  localparam integer AMP_W = 24;
  localparam integer AMP_FRAC = 16;
  localparam integer FILT_W = AMP_W + AMP_FRAC;
  localparam integer DIFF_W = FILT_W + 1;
  localparam integer NUM_W = 48;
  localparam integer RECIP_W = 25;
  localparam [RECIP_W-1:0] RECIP_MAX = {1'b0, {(RECIP_W - 1) {1'b1}}};

  // Amplitude filter, one step per dump in three clocks: the difference, the shifted step with its
  // rounding carry, then the sum. Dumps are at least 64 clocks apart, so the next dump always sees
  // the new value.
  reg signed [FILT_W-1:0] amp_filt_q;
  reg signed [DIFF_W-1:0] amp_diff_q;
  reg signed [FILT_W-1:0] amp_step_q;
  reg amp_carry_q;
  reg amp_diff_valid_q;
  reg amp_step_valid_q;
  wire signed [DIFF_W-1:0] amp_target = {dump_i[AMP_W-1], dump_i, {AMP_FRAC{1'b0}}};
  wire signed [DIFF_W-1:0] amp_diff = amp_target - {amp_filt_q[FILT_W-1], amp_filt_q};
  // Rounding half to even adds one to the shifted step when the bits shifted out are above one
  // half, or exactly one half with the step odd. The shift is at most 15.
  wire [15:0] amp_low = amp_diff_q[15:0];
  wire [15:0] amp_rest = amp_low & ~(16'hffff << amp_shift) & ~(16'h8000 >> (5'd16 - {1'b0, amp_shift}));
  wire amp_carry = (amp_shift != 4'd0) & amp_diff_q[{2'b00, amp_shift - 4'd1}] &
      ((|amp_rest) | amp_diff_q[{2'b00, amp_shift}]);
  // verilator lint_off UNUSEDSIGNAL
  // the step never reaches the guard bit
  wire signed [DIFF_W-1:0] amp_step = amp_diff_q >>> amp_shift;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      amp_filt_q       <= {FILT_W{1'b0}};
      amp_diff_q       <= {DIFF_W{1'b0}};
      amp_step_q       <= {FILT_W{1'b0}};
      amp_carry_q      <= 1'b0;
      amp_diff_valid_q <= 1'b0;
      amp_step_valid_q <= 1'b0;
    end else begin
      amp_diff_valid_q <= dump_valid;
      amp_step_valid_q <= amp_diff_valid_q;
      if (dump_valid) begin
        amp_diff_q <= amp_diff;
      end
      if (amp_diff_valid_q) begin
        amp_step_q  <= amp_step[FILT_W-1:0];
        amp_carry_q <= amp_carry;
      end
      if (amp_step_valid_q) begin
        amp_filt_q <= amp_filt_q + amp_step_q + {{(FILT_W - 1) {1'b0}}, amp_carry_q};
      end
    end
  end

  // rounded to the dump LSB, half to even
  // verilator lint_off UNUSEDSIGNAL
  // the fraction is dropped by the rounding
  wire signed [FILT_W-1:0] amp_round = amp_filt_q + {{(AMP_W) {1'b0}}, 1'b0, {(AMP_FRAC - 1) {1'b1}}} +
      {{(FILT_W - 1) {1'b0}}, amp_filt_q[AMP_FRAC]};
  // verilator lint_on UNUSEDSIGNAL

  // The rounded amplitude and its clamp are registered, so the reciprocal starts from registers.
  // The floor passes through one register only, as the divider start expects.
  reg signed [AMP_W-1:0] amp_value_q;
  reg [AMP_W-1:0] amp_clamped_q;

  // clamp at the floor and at one
  wire [AMP_W-1:0] amp_floor_min = (amp_floor == {AMP_W{1'b0}}) ? {{(AMP_W - 1) {1'b0}}, 1'b1} :
      amp_floor;
  wire amp_below = amp_value_q[AMP_W-1] | (amp_value_q < amp_floor_min);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      amp_value_q   <= {AMP_W{1'b0}};
      amp_clamped_q <= {{(AMP_W - 1) {1'b0}}, 1'b1};
    end else begin
      amp_value_q   <= amp_round[FILT_W-1:AMP_FRAC];
      amp_clamped_q <= amp_below ? amp_floor_min : amp_value_q;
    end
  end

  // leading zero count
  reg [4:0] amp_lz;
  integer k;

  always @(*) begin
    amp_lz = 5'd0;
    for (k = 0; k < AMP_W; k = k + 1) begin
      if (amp_clamped_q[k]) begin
        amp_lz = AMP_W[4:0] - 5'd1 - k[4:0];
      end
    end
  end

  wire [AMP_W-1:0] amp_norm = amp_clamped_q << amp_lz;

  // free-running reciprocal
  reg recip_start_q;
  reg [4:0] recip_norm_run_q;
  reg [4:0] recip_norm_q;
  reg [RECIP_W-1:0] recip_q;
  reg [AMP_W-1:0] recip_floor_run_q;
  reg [AMP_W-1:0] recip_floor_q;
  wire recip_busy;
  wire recip_done;
  wire [NUM_W-1:0] recip_quo;
  // verilator lint_off UNUSEDSIGNAL
  // the remainder of the reciprocal is not needed
  wire [AMP_W-1:0] recip_rem;
  // verilator lint_on UNUSEDSIGNAL

  rbx_divu #(
      .NUM_W       (NUM_W),
      .DEN_W       (AMP_W),
      .BITS_PER_CLK(1)
  ) u_recip (
      .clk  (clk),
      .rst_n(rst_n),
      .start(recip_start_q),
      .num  ({1'b1, {(NUM_W - 1) {1'b0}}}),
      .den  (amp_norm),
      .busy (recip_busy),
      .done (recip_done),
      .quo  (recip_quo),
      .rem  (recip_rem)
  );

  wire recip_over = |recip_quo[NUM_W-1:RECIP_W-1];

  // A reciprocal of an old floor can be far too large (up to 2^24 for the reset floor), so a new
  // floor abandons the division in flight.
  wire recip_floor_new = (recip_floor_run_q != amp_floor);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recip_start_q     <= 1'b0;
      recip_norm_run_q  <= 5'd0;
      recip_norm_q      <= 5'd0;
      recip_q           <= {RECIP_W{1'b0}};
      recip_floor_run_q <= {AMP_W{1'b0}};
      recip_floor_q     <= {AMP_W{1'b0}};
    end else begin
      recip_start_q <= (~recip_busy | recip_floor_new) & ~recip_start_q;
      if (recip_start_q) begin
        recip_norm_run_q  <= amp_lz;
        recip_floor_run_q <= amp_floor;
      end
      if (recip_done && !recip_start_q) begin
        recip_q       <= recip_over ? RECIP_MAX : recip_quo[RECIP_W-1:0];
        recip_norm_q  <= recip_norm_run_q;
        recip_floor_q <= recip_floor_run_q;
      end
    end
  end

  assign amp         = amp_value_q;
  assign recip       = recip_q;
  assign recip_norm  = recip_norm_q;
  assign recip_valid = (recip_floor_q == amp_floor);

endmodule
