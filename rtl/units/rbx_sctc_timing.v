// Timing loop filter of the suppressed-carrier demodulator
//
// A second-order loop turns each Gardner error into the signed step correction of the Farrow's
// symbol NCO. One multiplier takes the error times the proportional mantissa and, a clock later,
// times the integral mantissa. Each product is shifted, rounded half to even and saturated into
// units of 2^-16 correction LSB, the integral term adds into a saturating integrator, and the sum
// of integrator and proportional term is rounded to the 24-bit correction.
module rbx_sctc_timing (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        enable,
    input  wire        hold,
    input  wire        symbol,
    input  wire        cfg_load,
    input  wire [21:0] cfg_k1,
    input  wire [21:0] cfg_k2,
    input  wire        err_valid,
    input  wire [19:0] err,
    output wire        out_valid,
    output wire [23:0] corr,
    output wire        out_sat,
    output wire        sat_seen
);

  // verilator lint_off UNUSEDPARAM
  // shared include, this module uses only some of its fields
  `include "rbx_sctc_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer ERR_W = RBX_SCTC_TED_W;
  localparam integer MANT_W = RBX_SCTC_TL_MANT_W;
  localparam integer SHIFT_W = RBX_SCTC_TL_SHIFT_W;
  localparam integer COEF_W = MANT_W + SHIFT_W;
  localparam integer FRAC = RBX_SCTC_TL_FRAC;
  localparam integer ACC_W = RBX_SCTC_TL_ACC_W;
  localparam integer CORR_W = RBX_SCTC_FAR_CORR_W;
  localparam integer STAGES = RBX_SCTC_TL_MUL_STAGES;
  localparam integer LATENCY = RBX_SCTC_TL_LATENCY;
  localparam integer B_W = MANT_W + 1;
  localparam integer PROD_W = ERR_W + B_W;
  // The product is padded by 2^SHIFT_W zeros, so no shift loses a bit ahead of the rounding.
  localparam integer PAD = 1 << SHIFT_W;
  localparam integer LIFT = RBX_SCTC_TL_GAIN_EXP + FRAC;
  localparam integer EXT_W = PROD_W + PAD;
  localparam integer Q_W = PROD_W + LIFT;
  localparam integer DROP_W = PAD - LIFT;
  localparam integer CLAMP_W = ACC_W + 1;
  localparam integer SUM_W = ACC_W + 1;
  localparam integer CORR_Q_W = SUM_W - FRAC;
  localparam integer PHASES = LATENCY - 1;
  localparam integer COMMIT = LATENCY - 4;
  localparam integer LAST = LATENCY - 2;

  localparam signed [ACC_W-1:0] ACC_MAX = {1'b0, {(ACC_W - 1) {1'b1}}};
  localparam signed [ACC_W-1:0] ACC_MIN = {1'b1, {(ACC_W - 1) {1'b0}}};
  localparam signed [CLAMP_W-1:0] CLAMP_MAX = {1'b0, {(CLAMP_W - 1) {1'b1}}};
  localparam signed [CLAMP_W-1:0] CLAMP_MIN = {1'b1, {(CLAMP_W - 1) {1'b0}}};
  localparam signed [CORR_W-1:0] CORR_MAX = {1'b0, {(CORR_W - 1) {1'b1}}};
  localparam signed [CORR_W-1:0] CORR_MIN = {1'b1, {(CORR_W - 1) {1'b0}}};

  // coefficients: pending copy, taken at a symbol boundary
  reg [COEF_W-1:0] tl_pend_k1_q;
  reg [COEF_W-1:0] tl_pend_k2_q;
  reg tl_pend_q;
  reg [COEF_W-1:0] tl_k1_q;
  reg [COEF_W-1:0] tl_k2_q;

  wire tl_apply = (symbol | ~enable) & (cfg_load | tl_pend_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tl_pend_k1_q <= {COEF_W{1'b0}};
      tl_pend_k2_q <= {COEF_W{1'b0}};
      tl_pend_q    <= 1'b0;
      tl_k1_q      <= {COEF_W{1'b0}};
      tl_k2_q      <= {COEF_W{1'b0}};
    end else begin
      if (cfg_load) begin
        tl_pend_k1_q <= cfg_k1;
        tl_pend_k2_q <= cfg_k2;
      end
      if (tl_apply) begin
        tl_k1_q   <= cfg_load ? cfg_k1 : tl_pend_k1_q;
        tl_k2_q   <= cfg_load ? cfg_k2 : tl_pend_k2_q;
        tl_pend_q <= 1'b0;
      end else if (cfg_load) begin
        tl_pend_q <= 1'b1;
      end
    end
  end

  // update schedule, one bit a clock after the error strobe
  wire tl_start = err_valid & enable;
  reg [PHASES-1:0] tl_phase_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tl_phase_q <= {PHASES{1'b0}};
    end else if (!enable) begin
      tl_phase_q <= {PHASES{1'b0}};
    end else begin
      tl_phase_q <= {tl_phase_q[PHASES-2:0], tl_start};
    end
  end

  // error and the coefficients of this update
  reg signed [ERR_W-1:0] tl_err_q;
  reg [MANT_W-1:0] tl_m2_q;
  reg [SHIFT_W-1:0] tl_s1_q;
  reg [SHIFT_W-1:0] tl_s2_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tl_err_q <= {ERR_W{1'b0}};
      tl_m2_q  <= {MANT_W{1'b0}};
      tl_s1_q  <= {SHIFT_W{1'b0}};
      tl_s2_q  <= {SHIFT_W{1'b0}};
    end else if (tl_start) begin
      tl_err_q <= err;
      tl_m2_q  <= tl_k2_q[MANT_W-1:0];
      tl_s1_q  <= tl_k1_q[COEF_W-1:MANT_W];
      tl_s2_q  <= tl_k2_q[COEF_W-1:MANT_W];
    end
  end

  // shared multiplier: proportional product, then integral product
  wire tl_mul_in = tl_start | tl_phase_q[0];
  wire signed [ERR_W-1:0] tl_mul_a = tl_start ? $signed(err) : tl_err_q;
  wire signed [B_W-1:0] tl_mul_b = tl_start ? $signed(
      {1'b0, tl_k1_q[MANT_W-1:0]}
  ) : $signed(
      {1'b0, tl_m2_q}
  );
  wire tl_mul_valid;
  wire signed [PROD_W-1:0] tl_mul_p;

  rbx_mul #(
      .A_W(ERR_W),
      .B_W(B_W),
      .STAGES(STAGES)
  ) u_mul (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(tl_mul_in),
      .a(tl_mul_a),
      .b(tl_mul_b),
      .out_valid(tl_mul_valid),
      .p(tl_mul_p)
  );

  // scale by 2^(32 - s) into 2^-16 correction LSB, clamped to one bit above the term width
  wire tl_is_int = tl_phase_q[STAGES];
  wire [SHIFT_W-1:0] tl_shift = tl_is_int ? tl_s2_q : tl_s1_q;
  wire signed [EXT_W-1:0] tl_ext = {tl_mul_p, {PAD{1'b0}}};
  wire signed [EXT_W-1:0] tl_shifted = tl_ext >>> tl_shift;
  wire signed [Q_W-1:0] tl_scaled = tl_shifted[EXT_W-1:DROP_W];
  wire tl_half = tl_shifted[DROP_W-1];
  wire tl_sticky = |tl_shifted[DROP_W-2:0];
  wire tl_up = tl_half & (tl_sticky | tl_scaled[0]);
  wire tl_fits = (&tl_scaled[Q_W-1:CLAMP_W-1]) | ~(|tl_scaled[Q_W-1:CLAMP_W-1]);

  reg signed [CLAMP_W-1:0] tl_term_s1;
  reg tl_up_s1;
  reg tl_valid_s1;
  reg tl_is_int_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tl_term_s1   <= {CLAMP_W{1'b0}};
      tl_up_s1     <= 1'b0;
      tl_valid_s1  <= 1'b0;
      tl_is_int_s1 <= 1'b0;
    end else begin
      tl_valid_s1  <= tl_mul_valid;
      tl_is_int_s1 <= tl_is_int;
      if (tl_mul_valid) begin
        tl_term_s1 <= tl_fits ? tl_scaled[CLAMP_W-1:0] : tl_scaled[Q_W-1] ? CLAMP_MIN : CLAMP_MAX;
        tl_up_s1   <= tl_up;
      end
    end
  end

  // rounding and saturation of each term
  wire signed [CLAMP_W:0] tl_rounded = {tl_term_s1[CLAMP_W-1], tl_term_s1} + {
      {CLAMP_W{1'b0}}, tl_up_s1
  };
  wire tl_term_high = tl_rounded > $signed({2'b00, ACC_MAX});
  wire tl_term_low = tl_rounded < $signed({2'b11, ACC_MIN});
  wire signed [ACC_W-1:0] tl_term = tl_term_high ? ACC_MAX :
      tl_term_low ? ACC_MIN : tl_rounded[ACC_W-1:0];

  reg signed [ACC_W-1:0] tl_prop_s2;
  reg tl_prop_sat_s2;
  reg signed [ACC_W-1:0] tl_int_s2;
  reg tl_int_sat_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tl_prop_s2     <= {ACC_W{1'b0}};
      tl_prop_sat_s2 <= 1'b0;
      tl_int_s2      <= {ACC_W{1'b0}};
      tl_int_sat_s2  <= 1'b0;
    end else if (tl_valid_s1) begin
      if (tl_is_int_s1) begin
        tl_int_s2     <= tl_term;
        tl_int_sat_s2 <= tl_term_high | tl_term_low;
      end else begin
        tl_prop_s2     <= tl_term;
        tl_prop_sat_s2 <= tl_term_high | tl_term_low;
      end
    end
  end

  // saturating integrator and proportional term
  reg signed [ACC_W-1:0] tl_integ_q;
  reg signed [ACC_W-1:0] tl_prop_q;
  reg tl_commit_sat_q;

  wire tl_commit = tl_phase_q[COMMIT];
  wire signed [SUM_W-1:0] tl_integ_sum = {tl_integ_q[ACC_W-1], tl_integ_q} +
      {tl_int_s2[ACC_W-1], tl_int_s2};
  wire tl_integ_high = tl_integ_sum > $signed({1'b0, ACC_MAX});
  wire tl_integ_low = tl_integ_sum < $signed({1'b1, ACC_MIN});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tl_integ_q      <= {ACC_W{1'b0}};
      tl_prop_q       <= {ACC_W{1'b0}};
      tl_commit_sat_q <= 1'b0;
    end else if (!enable) begin
      tl_integ_q      <= {ACC_W{1'b0}};
      tl_prop_q       <= {ACC_W{1'b0}};
      tl_commit_sat_q <= 1'b0;
    end else if (hold) begin
      tl_prop_q       <= {ACC_W{1'b0}};
      tl_commit_sat_q <= 1'b0;
    end else begin
      tl_commit_sat_q <= tl_commit & (tl_prop_sat_s2 | tl_int_sat_s2 | tl_integ_high |
          tl_integ_low);
      if (tl_commit) begin
        tl_integ_q <= tl_integ_high ? ACC_MAX : tl_integ_low ? ACC_MIN : tl_integ_sum[ACC_W-1:0];
        tl_prop_q  <= tl_prop_s2;
      end
    end
  end

  // loop sum
  reg signed [SUM_W-1:0] tl_sum_s4;
  reg tl_sat_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tl_sum_s4 <= {SUM_W{1'b0}};
      tl_sat_s4 <= 1'b0;
    end else begin
      tl_sum_s4 <= {tl_integ_q[ACC_W-1], tl_integ_q} + {tl_prop_q[ACC_W-1], tl_prop_q};
      tl_sat_s4 <= tl_commit_sat_q;
    end
  end

  // correction, rounded half to even and saturated
  wire signed [CORR_Q_W-1:0] tl_corr_floor = tl_sum_s4[SUM_W-1:FRAC];
  wire tl_corr_up = tl_sum_s4[FRAC-1] & ((|tl_sum_s4[FRAC-2:0]) | tl_corr_floor[0]);
  wire signed [CORR_Q_W:0] tl_corr_rounded = {tl_corr_floor[CORR_Q_W-1], tl_corr_floor} +
      {{CORR_Q_W{1'b0}}, tl_corr_up};
  wire tl_corr_high = tl_corr_rounded > $signed({{(CORR_Q_W - CORR_W + 1) {1'b0}}, CORR_MAX});
  wire tl_corr_low = tl_corr_rounded < $signed({{(CORR_Q_W - CORR_W + 1) {1'b1}}, CORR_MIN});
  wire tl_last = tl_phase_q[LAST];
  wire tl_sat_now = tl_last & (tl_sat_s4 | tl_corr_high | tl_corr_low);

  reg signed [CORR_W-1:0] tl_corr_q;
  reg tl_out_valid_q;
  reg tl_out_sat_q;
  reg tl_sat_seen_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tl_corr_q      <= {CORR_W{1'b0}};
      tl_out_valid_q <= 1'b0;
      tl_out_sat_q   <= 1'b0;
      tl_sat_seen_q  <= 1'b0;
    end else begin
      tl_corr_q <= tl_corr_high ? CORR_MAX : tl_corr_low ? CORR_MIN : tl_corr_rounded[CORR_W-1:0];
      tl_out_valid_q <= tl_last;
      tl_out_sat_q <= tl_sat_now;
      tl_sat_seen_q <= enable & (tl_sat_seen_q | tl_sat_now);
    end
  end

  assign out_valid = tl_out_valid_q;
  assign corr = tl_corr_q;
  assign out_sat = tl_out_sat_q;
  assign sat_seen = tl_sat_seen_q;

endmodule
