// Carrier derotation of the suppressed-carrier front end
//
// The unit keeps its own 40-bit carrier NCO in the carrier PLL's word format, which advances by the
// frequency word every clock and takes a new word on freq_load. On each input strobe the phase is
// sampled, its sin and cos are looked up, and the sample is multiplied by the conjugate phasor on
// one shared multiplier over four clocks (I cos, Q sin, Q cos, I sin). The pair sums are rounded
// half to even to the 18-bit stream word, which keeps two fraction bits below the input LSB.
// Strobes must be at least five clocks apart.
module rbx_sctc_derot (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        freq_load,
    input  wire [39:0] freq_word,
    output wire [39:0] derot_freq,
    input  wire        in_valid,
    input  wire [15:0] in_i,
    input  wire [15:0] in_q,
    output wire        out_valid,
    output wire [17:0] out_i,
    output wire [17:0] out_q,
    output wire        out_sat
);

  // verilator lint_off UNUSEDPARAM
  // shared includes, this module uses only some of their fields
  `include "rbx_defs.vh"
  `include "rbx_sctc_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer IN_W = RBX_SCTC_IQ_W;
  localparam integer OUT_W = RBX_SCTC_FILT_W;
  localparam integer MUL_STAGES = 3;
  localparam integer PROD_W = IN_W + RBX_TRIG_W;
  localparam integer SUM_W = PROD_W + 1;
  localparam integer DROP = RBX_TRIG_W - 1 - RBX_SCTC_FRAC_W;
  localparam integer ROUND_W = SUM_W - DROP;
  localparam signed [ROUND_W-1:0] OUT_MAX = (1 <<< (OUT_W - 1)) - 1;
  localparam signed [ROUND_W-1:0] OUT_MIN = -(1 <<< (OUT_W - 1));

  // carrier NCO
  reg [RBX_NCO_W-1:0] derot_phase_q;
  reg [RBX_NCO_W-1:0] derot_freq_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      derot_phase_q <= {RBX_NCO_W{1'b0}};
      derot_freq_q  <= {RBX_NCO_W{1'b0}};
    end else begin
      derot_phase_q <= derot_phase_q + derot_freq_q;
      if (freq_load) begin
        derot_freq_q <= freq_word;
      end
    end
  end

  assign derot_freq = derot_freq_q;

  // sample and phase on the strobe
  reg signed [IN_W-1:0] derot_i_s0;
  reg signed [IN_W-1:0] derot_q_s0;
  reg [RBX_TRIG_PHASE_W-1:0] derot_trig_phase_s0;
  reg [RBX_SINCOS_LAT:0] derot_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      derot_i_s0          <= {IN_W{1'b0}};
      derot_q_s0          <= {IN_W{1'b0}};
      derot_trig_phase_s0 <= {RBX_TRIG_PHASE_W{1'b0}};
      derot_valid_q       <= {(RBX_SINCOS_LAT + 1) {1'b0}};
    end else begin
      derot_valid_q <= {derot_valid_q[RBX_SINCOS_LAT-1:0], in_valid};
      if (in_valid) begin
        derot_i_s0          <= in_i;
        derot_q_s0          <= in_q;
        // the table adds half an LSB, so truncating the phase here is unbiased
        derot_trig_phase_s0 <= derot_phase_q[RBX_NCO_W-1-:RBX_TRIG_PHASE_W];
      end
    end
  end

  wire signed [RBX_TRIG_W-1:0] derot_sin;
  wire signed [RBX_TRIG_W-1:0] derot_cos;

  rbx_sincos #(
      .PHASE_W(RBX_TRIG_PHASE_W),
      .OUT_W  (RBX_TRIG_W)
  ) u_sincos (
      .clk  (clk),
      .rst_n(rst_n),
      .phase(derot_trig_phase_s0),
      .sin  (derot_sin),
      .cos  (derot_cos)
  );

  // four products on one multiplier; the sample is copied so the next strobe can land meanwhile
  reg signed [IN_W-1:0] derot_i_s1;
  reg signed [IN_W-1:0] derot_q_s1;
  reg signed [RBX_TRIG_W-1:0] derot_sin_s1;
  reg signed [RBX_TRIG_W-1:0] derot_cos_s1;
  reg [1:0] derot_slot_q;
  reg derot_busy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      derot_i_s1   <= {IN_W{1'b0}};
      derot_q_s1   <= {IN_W{1'b0}};
      derot_sin_s1 <= {RBX_TRIG_W{1'b0}};
      derot_cos_s1 <= {RBX_TRIG_W{1'b0}};
      derot_slot_q <= 2'd0;
      derot_busy_q <= 1'b0;
    end else if (derot_valid_q[RBX_SINCOS_LAT]) begin
      derot_i_s1   <= derot_i_s0;
      derot_q_s1   <= derot_q_s0;
      derot_sin_s1 <= derot_sin;
      derot_cos_s1 <= derot_cos;
      derot_slot_q <= 2'd0;
      derot_busy_q <= 1'b1;
    end else if (derot_busy_q) begin
      derot_slot_q <= derot_slot_q + 2'd1;
      if (derot_slot_q == 2'd3) begin
        derot_busy_q <= 1'b0;
      end
    end
  end

  reg signed [      IN_W-1:0] derot_mul_a;
  reg signed [RBX_TRIG_W-1:0] derot_mul_b;

  always @(*) begin
    case (derot_slot_q)
      2'd0: begin
        derot_mul_a = derot_i_s1;
        derot_mul_b = derot_cos_s1;
      end
      2'd1: begin
        derot_mul_a = derot_q_s1;
        derot_mul_b = derot_sin_s1;
      end
      2'd2: begin
        derot_mul_a = derot_q_s1;
        derot_mul_b = derot_cos_s1;
      end
      default: begin
        derot_mul_a = derot_i_s1;
        derot_mul_b = derot_sin_s1;
      end
    endcase
  end

  wire derot_prod_valid;
  wire signed [PROD_W-1:0] derot_prod;

  rbx_mul #(
      .A_W   (IN_W),
      .B_W   (RBX_TRIG_W),
      .STAGES(MUL_STAGES)
  ) u_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (derot_busy_q),
      .a        (derot_mul_a),
      .b        (derot_mul_b),
      .out_valid(derot_prod_valid),
      .p        (derot_prod)
  );

  // pair sums: I' = I cos + Q sin, Q' = Q cos - I sin
  reg [1:0] derot_out_slot_q;
  reg signed [PROD_W-1:0] derot_first_q;
  wire signed [SUM_W-1:0] derot_first_ext = {derot_first_q[PROD_W-1], derot_first_q};
  wire signed [SUM_W-1:0] derot_prod_ext = {derot_prod[PROD_W-1], derot_prod};
  wire signed [SUM_W-1:0] derot_pair = derot_out_slot_q[1] ? (derot_first_ext - derot_prod_ext) :
      (derot_first_ext + derot_prod_ext);

  // round half to even, saturate
  wire derot_up = derot_pair[DROP-1] & ((|derot_pair[DROP-2:0]) | derot_pair[DROP]);
  wire signed [ROUND_W-1:0] derot_rounded = derot_pair[SUM_W-1:DROP] +
      {{(ROUND_W - 1) {1'b0}}, derot_up};
  wire derot_high = derot_rounded > OUT_MAX;
  wire derot_low = derot_rounded < OUT_MIN;
  wire [OUT_W-1:0] derot_limited = derot_high ? OUT_MAX[OUT_W-1:0] :
      derot_low ? OUT_MIN[OUT_W-1:0] : derot_rounded[OUT_W-1:0];

  reg signed [OUT_W-1:0] derot_out_i_q;
  reg signed [OUT_W-1:0] derot_out_q_q;
  reg derot_sat_i_q;
  reg derot_out_sat_q;
  reg derot_out_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      derot_out_slot_q  <= 2'd0;
      derot_first_q     <= {PROD_W{1'b0}};
      derot_out_i_q     <= {OUT_W{1'b0}};
      derot_out_q_q     <= {OUT_W{1'b0}};
      derot_sat_i_q     <= 1'b0;
      derot_out_sat_q   <= 1'b0;
      derot_out_valid_q <= 1'b0;
    end else begin
      derot_out_valid_q <= 1'b0;
      derot_out_sat_q   <= 1'b0;
      if (derot_prod_valid) begin
        derot_out_slot_q <= derot_out_slot_q + 2'd1;
        if (!derot_out_slot_q[0]) begin
          derot_first_q <= derot_prod;
        end else if (!derot_out_slot_q[1]) begin
          derot_out_i_q <= derot_limited;
          derot_sat_i_q <= derot_high | derot_low;
        end else begin
          derot_out_q_q     <= derot_limited;
          derot_out_sat_q   <= derot_sat_i_q | derot_high | derot_low;
          derot_out_valid_q <= 1'b1;
        end
      end
    end
  end

  assign out_valid = derot_out_valid_q;
  assign out_i = derot_out_i_q;
  assign out_q = derot_out_q_q;
  assign out_sat = derot_out_sat_q;

endmodule
