// Sine and cosine of a phase word
//
// The phase is folded into the first quadrant and looked up in a 256-segment quarter-wave table of base
// and slope, then interpolated linearly over the 10 low phase bits and rounded half to even. The table is
// sampled half a phase LSB late, so the outputs are sin and cos of (phase + 1/2) LSB and the folding by
// bit complement is exact. One result per clock, RBX_SINCOS_LAT clocks after the phase. The table is built
// for 16-bit outputs, and a narrower OUT_W drops more bits at the rounding.
module rbx_sincos #(
    parameter integer PHASE_W = 20,
    parameter integer OUT_W   = 16
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire        [PHASE_W-1:0] phase,
    output wire signed [  OUT_W-1:0] sin,
    output wire signed [  OUT_W-1:0] cos
);

  localparam integer ADDR_W = 8;
  localparam integer FRAC_W = 10;
  localparam integer GUARD_W = 4;
  localparam integer BASE_W = GUARD_W + 15;
  localparam integer SLOPE_W = 12;
  localparam integer TABLE_W = BASE_W + SLOPE_W;
  localparam integer QUARTER_W = ADDR_W + FRAC_W;
  localparam integer LOW_W = 20 - PHASE_W;
  localparam integer ACC_W = BASE_W + FRAC_W + 1;
  localparam integer DROP_W = GUARD_W + FRAC_W + 16 - OUT_W;
  localparam integer MAG_W = ACC_W - DROP_W;
  localparam [MAG_W-1:0] MAG_MAX = {1'b0, {(MAG_W - 1) {1'b1}}};

  // widen or narrow to the 20-bit table phase
  wire [19:0] trig_phase;

  generate
    if (PHASE_W >= 20) begin : g_narrow
      assign trig_phase = phase[PHASE_W-1:PHASE_W-20];
    end else begin : g_widen
      assign trig_phase = {phase, {LOW_W{1'b0}}};
    end
  endgenerate

  wire [19:0] trig_phase_cos = trig_phase + 20'h40000;

  // fold into the first quadrant
  reg [ADDR_W-1:0] trig_addr_sin_s1;
  reg [ADDR_W-1:0] trig_addr_cos_s1;
  reg [FRAC_W-1:0] trig_frac_sin_s1;
  reg [FRAC_W-1:0] trig_frac_cos_s1;
  reg [2:0] trig_neg_sin_q;
  reg [2:0] trig_neg_cos_q;

  wire [QUARTER_W-1:0] trig_x_sin = trig_phase[18] ? ~trig_phase[QUARTER_W-1:0] : trig_phase[QUARTER_W-1:0];
  wire [QUARTER_W-1:0] trig_x_cos = trig_phase_cos[18] ? ~trig_phase_cos[QUARTER_W-1:0] : trig_phase_cos[QUARTER_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trig_addr_sin_s1 <= {ADDR_W{1'b0}};
      trig_addr_cos_s1 <= {ADDR_W{1'b0}};
      trig_frac_sin_s1 <= {FRAC_W{1'b0}};
      trig_frac_cos_s1 <= {FRAC_W{1'b0}};
      trig_neg_sin_q   <= 3'b000;
      trig_neg_cos_q   <= 3'b000;
    end else begin
      trig_addr_sin_s1 <= trig_x_sin[QUARTER_W-1:FRAC_W];
      trig_addr_cos_s1 <= trig_x_cos[QUARTER_W-1:FRAC_W];
      trig_frac_sin_s1 <= trig_x_sin[FRAC_W-1:0];
      trig_frac_cos_s1 <= trig_x_cos[FRAC_W-1:0];
      trig_neg_sin_q   <= {trig_neg_sin_q[1:0], trig_phase[19]};
      trig_neg_cos_q   <= {trig_neg_cos_q[1:0], trig_phase_cos[19]};
    end
  end

  // table lookup
  wire [TABLE_W-1:0] trig_entry_sin;
  wire [TABLE_W-1:0] trig_entry_cos;

  rbx_sincos_table u_table_sin (
      .addr(trig_addr_sin_s1),
      .data(trig_entry_sin)
  );

  rbx_sincos_table u_table_cos (
      .addr(trig_addr_cos_s1),
      .data(trig_entry_cos)
  );

  reg [BASE_W-1:0] trig_base_sin_s2;
  reg [BASE_W-1:0] trig_base_cos_s2;
  reg [BASE_W-1:0] trig_base_sin_s3;
  reg [BASE_W-1:0] trig_base_cos_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trig_base_sin_s2 <= {BASE_W{1'b0}};
      trig_base_cos_s2 <= {BASE_W{1'b0}};
      trig_base_sin_s3 <= {BASE_W{1'b0}};
      trig_base_cos_s3 <= {BASE_W{1'b0}};
    end else begin
      trig_base_sin_s2 <= trig_entry_sin[TABLE_W-1:SLOPE_W];
      trig_base_cos_s2 <= trig_entry_cos[TABLE_W-1:SLOPE_W];
      trig_base_sin_s3 <= trig_base_sin_s2;
      trig_base_cos_s3 <= trig_base_cos_s2;
    end
  end

  // slope times fraction
  // verilator lint_off PINCONNECTEMPTY
  // the valid pipe of the multipliers is not needed here
  wire signed [SLOPE_W+FRAC_W+1:0] trig_step_sin;
  wire signed [SLOPE_W+FRAC_W+1:0] trig_step_cos;

  rbx_mul #(
      .A_W(SLOPE_W + 1),
      .B_W(FRAC_W + 1),
      .STAGES(2)
  ) u_mul_sin (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(1'b0),
      .a({1'b0, trig_entry_sin[SLOPE_W-1:0]}),
      .b({1'b0, trig_frac_sin_s1}),
      .out_valid(),
      .p(trig_step_sin)
  );

  rbx_mul #(
      .A_W(SLOPE_W + 1),
      .B_W(FRAC_W + 1),
      .STAGES(2)
  ) u_mul_cos (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(1'b0),
      .a({1'b0, trig_entry_cos[SLOPE_W-1:0]}),
      .b({1'b0, trig_frac_cos_s1}),
      .out_valid(),
      .p(trig_step_cos)
  );
  // verilator lint_on PINCONNECTEMPTY

  // interpolate, round half to even, unfold the sign
  wire [ACC_W-1:0] trig_acc_sin = {1'b0, trig_base_sin_s3, {FRAC_W{1'b0}}} + {{(ACC_W - SLOPE_W - FRAC_W - 2) {1'b0}}, trig_step_sin};
  wire [ACC_W-1:0] trig_acc_cos = {1'b0, trig_base_cos_s3, {FRAC_W{1'b0}}} + {{(ACC_W - SLOPE_W - FRAC_W - 2) {1'b0}}, trig_step_cos};

  wire trig_up_sin = trig_acc_sin[DROP_W-1] & ((|trig_acc_sin[DROP_W-2:0]) | trig_acc_sin[DROP_W]);
  wire trig_up_cos = trig_acc_cos[DROP_W-1] & ((|trig_acc_cos[DROP_W-2:0]) | trig_acc_cos[DROP_W]);

  wire [MAG_W-1:0] trig_round_sin = trig_acc_sin[ACC_W-1:DROP_W] + {{(MAG_W - 1) {1'b0}}, trig_up_sin};
  wire [MAG_W-1:0] trig_round_cos = trig_acc_cos[ACC_W-1:DROP_W] + {{(MAG_W - 1) {1'b0}}, trig_up_cos};

  // clamp to the amplitude 2^(OUT_W-1)-1
  wire [MAG_W-1:0] trig_clamp_sin = (trig_round_sin > MAG_MAX) ? MAG_MAX : trig_round_sin;
  wire [MAG_W-1:0] trig_clamp_cos = (trig_round_cos > MAG_MAX) ? MAG_MAX : trig_round_cos;
  wire [OUT_W-1:0] trig_mag_sin = trig_clamp_sin[OUT_W-1:0];
  wire [OUT_W-1:0] trig_mag_cos = trig_clamp_cos[OUT_W-1:0];

  reg signed [OUT_W-1:0] trig_sin_s4;
  reg signed [OUT_W-1:0] trig_cos_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trig_sin_s4 <= {OUT_W{1'b0}};
      trig_cos_s4 <= {OUT_W{1'b0}};
    end else begin
      trig_sin_s4 <= trig_neg_sin_q[2] ? -trig_mag_sin : trig_mag_sin;
      trig_cos_s4 <= trig_neg_cos_q[2] ? -trig_mag_cos : trig_mag_cos;
    end
  end

  assign sin = trig_sin_s4;
  assign cos = trig_cos_s4;

endmodule
