// Third-order carrier loop filter
//
// After each dump one shared multiplier forms the phase error e = Q R 2^(n-31) and then K1 e, K2 e
// and K3 e. The word f + K1 e is taken before f and r move. The frequency integrator f (words, 32 fraction bits) and the rate integrator r (words per
// dump) hold physical quantities, so a coefficient change is bumpless, and r is rescaled by a shift
// when the dump length changes. Presets and false-lock steps write f directly and also leave as a
// new NCO word.
module rbx_cpll_filt (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        loop_run,
    input  wire        dump_valid,
    input  wire [23:0] dump_q,
    input  wire [ 3:0] dump_log2,
    input  wire [ 3:0] next_log2,
    input  wire [24:0] recip,
    input  wire [ 4:0] recip_norm,
    input  wire        recip_valid,
    input  wire [21:0] coef_k1,
    input  wire [21:0] coef_k2,
    input  wire [21:0] coef_k3,
    input  wire        preset_req,
    input  wire [39:0] preset_word,
    input  wire        step_req,
    input  wire [39:0] step_word,
    output wire        nco_req,
    output wire [39:0] nco_req_word,
    output wire [23:0] filt_err,
    output wire [39:0] filt_freq,
    output wire [39:0] filt_rate,
    output wire        evt_sat
);

  // verilator lint_off UNUSEDPARAM
  // shared include, this module uses only some of its fields
  `include "rbx_cpll_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer WORD_W = 40;
  localparam integer FRAC_W = RBX_CPLL_FRAC_W;
  localparam integer F_W = WORD_W + FRAC_W;
  localparam integer R_W = RBX_CPLL_RATE_INT_W + FRAC_W;
  localparam integer T_W = 80;
  localparam integer ERR_W = RBX_CPLL_ERR_W;
  localparam integer MUL_A_W = 25;
  localparam integer MUL_B_W = 26;
  localparam integer P_W = MUL_A_W + MUL_B_W;
  localparam integer MUL_STAGES = 3;
  localparam integer SH_W = T_W + 4;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_WAIT_ERR = 3'd1;
  localparam [2:0] ST_K1 = 3'd2;
  localparam [2:0] ST_K2 = 3'd3;
  localparam [2:0] ST_K3 = 3'd4;
  localparam [2:0] ST_WAIT_PROD = 3'd5;
  localparam [2:0] ST_WORD = 3'd6;
  localparam [2:0] ST_RATE = 3'd7;
  localparam [4:0] RATE_AVG_LOG2 = 5'd16;
  localparam integer AVG_AGE_W = 20;
  localparam [AVG_AGE_W-1:0] AVG_FULL = 20'h80000;

  localparam signed [T_W-1:0] F_MAX = {{(T_W - F_W + 1) {1'b0}}, {(F_W - 1) {1'b1}}};
  localparam signed [T_W-1:0] F_MIN = {{(T_W - F_W + 1) {1'b1}}, {(F_W - 1) {1'b0}}};
  localparam signed [T_W-1:0] R_MAX = {{(T_W - R_W + 1) {1'b0}}, {(R_W - 1) {1'b1}}};
  localparam signed [T_W-1:0] R_MIN = {{(T_W - R_W + 1) {1'b1}}, {(R_W - 1) {1'b0}}};
  localparam signed [T_W-1:0] W_MAX = {{(T_W - WORD_W + 1) {1'b0}}, {(WORD_W - 1) {1'b1}}};
  localparam signed [T_W-1:0] W_MIN = {{(T_W - WORD_W + 1) {1'b1}}, {(WORD_W - 1) {1'b0}}};
  localparam signed [P_W-1:0] E_MAX = {{(P_W - ERR_W + 1) {1'b0}}, {(ERR_W - 1) {1'b1}}};
  localparam signed [P_W-1:0] E_MIN = {{(P_W - ERR_W + 1) {1'b1}}, {(ERR_W - 1) {1'b0}}};

  // shift right with rounding half to even
  function signed [T_W-1:0] round_shift;
    input signed [T_W-1:0] value;
    input [6:0] shift;
    reg signed [T_W-1:0] half;
    begin
      if (shift == 7'd0) begin
        round_shift = value;
      end else begin
        half = ({{(T_W - 1) {1'b0}}, 1'b1} << (shift - 1)) - 1;
        round_shift = (value + half + $signed({{(T_W - 1) {1'b0}}, value[{1'b0, shift[5:0]}]})) >>>
            shift;
      end
    end
  endfunction

  // the same rounding, four bits wider for the product shifter
  function signed [SH_W-1:0] round_shift_product;
    input signed [SH_W-1:0] value;
    input [6:0] shift;
    reg signed [SH_W-1:0] half;
    begin
      if (shift == 7'd0) begin
        round_shift_product = value;
      end else begin
        half = ({{(SH_W - 1) {1'b0}}, 1'b1} << (shift - 1)) - 1;
        round_shift_product =
            (value + half + $signed({{(SH_W - 1) {1'b0}}, value[{1'b0, shift[5:0]}]})) >>> shift;
      end
    end
  endfunction

  function signed [T_W-1:0] clamp;
    input signed [T_W-1:0] value;
    input signed [T_W-1:0] upper;
    input signed [T_W-1:0] lower;
    begin
      if (value > upper) begin
        clamp = upper;
      end else if (value < lower) begin
        clamp = lower;
      end else begin
        clamp = value;
      end
    end
  endfunction

  reg [2:0] filt_state_q;
  reg [1:0] filt_out_index_q;
  reg signed [F_W-1:0] filt_f_q;
  reg signed [R_W-1:0] filt_r_q;
  reg signed [T_W-1:0] filt_f_part_q;
  reg signed [T_W-1:0] filt_word_sum_q;
  reg signed [ERR_W-1:0] filt_err_q;
  reg [4:0] filt_norm_q;
  reg [3:0] filt_dump_log2_q;
  reg filt_step_pending_q;
  reg signed [WORD_W-1:0] filt_step_q;
  reg filt_req_q;
  reg [WORD_W-1:0] filt_word_q;
  reg filt_sat_q;
  reg [MUL_STAGES-1:0] filt_inflight_q;
  reg signed [R_W-1:0] filt_r_avg_q;
  reg [AVG_AGE_W-1:0] filt_avg_age_q;
  reg [65:0] filt_coef_q;
  reg filt_coef_change_q;
  reg signed [T_W-1:0] filt_term_q;
  reg [1:0] filt_term_index_q;
  reg filt_term_valid_q;

  // The next dump length changes only on a dump boundary, many clocks before the rescale, so a
  // registered copy takes the configuration decode off the rescale paths.
  reg [3:0] filt_next_log2_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filt_next_log2_q <= 4'd3;
    end else begin
      filt_next_log2_q <= next_log2;
    end
  end

  // shared multiplier
  reg filt_mul_valid;
  reg signed [MUL_A_W-1:0] filt_mul_a;
  reg signed [MUL_B_W-1:0] filt_mul_b;
  wire filt_prod_valid;
  wire signed [P_W-1:0] filt_prod;

  always @(*) begin
    filt_mul_valid = 1'b0;
    filt_mul_a = {MUL_A_W{1'b0}};
    filt_mul_b = {MUL_B_W{1'b0}};
    case (filt_state_q)
      ST_IDLE: begin
        // Products left over from an aborted update must drain first, and a dump that comes
        // before the reciprocal of a new amplitude floor is skipped.
        filt_mul_valid = dump_valid & loop_run & ~preset_req & ~(|filt_inflight_q) & recip_valid;
        filt_mul_a = {dump_q[ERR_W-1], dump_q};
        filt_mul_b = {1'b0, recip};
      end
      ST_K1: begin
        filt_mul_valid = 1'b1;
        filt_mul_a = {filt_err_q[ERR_W-1], filt_err_q};
        filt_mul_b = {10'd0, coef_k1[15:0]};
      end
      ST_K2: begin
        filt_mul_valid = 1'b1;
        filt_mul_a = {filt_err_q[ERR_W-1], filt_err_q};
        filt_mul_b = {10'd0, coef_k2[15:0]};
      end
      ST_K3: begin
        filt_mul_valid = 1'b1;
        filt_mul_a = {filt_err_q[ERR_W-1], filt_err_q};
        filt_mul_b = {10'd0, coef_k3[15:0]};
      end
      default: begin
        filt_mul_valid = 1'b0;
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
      .in_valid (filt_mul_valid),
      .a        (filt_mul_a),
      .b        (filt_mul_b),
      .out_valid(filt_prod_valid),
      .p        (filt_prod)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filt_inflight_q <= {MUL_STAGES{1'b0}};
    end else begin
      filt_inflight_q <= {filt_inflight_q[MUL_STAGES-2:0], filt_mul_valid};
    end
  end

  // One shifter for every product. Each product is taken up by 2^32 and then shifted right with
  // rounding, by 63 - n for the phase error Q R 2^(n-31) and by s for a term m e 2^(32-s) in units
  // of 2^-32 word. The four extra bits keep Q R 2^32 and its rounding offset in range.
  wire [6:0] filt_prod_shift = (filt_state_q == ST_WAIT_ERR) ? 7'd63 - {2'b00, filt_norm_q} :
      {1'b0, (filt_out_index_q == 2'd1) ? coef_k1[21:16] : (filt_out_index_q == 2'd2) ?
      coef_k2[21:16] : coef_k3[21:16]};
  wire signed [SH_W-1:0] filt_prod_up = {{(SH_W - P_W) {filt_prod[P_W-1]}}, filt_prod} <<< FRAC_W;
  // verilator lint_off UNUSEDSIGNAL
  // error and terms fit T_W bits after the shift
  wire signed [SH_W-1:0] filt_prod_shifted = round_shift_product(filt_prod_up, filt_prod_shift);
  // verilator lint_on UNUSEDSIGNAL

  // phase error from Q R
  wire signed [T_W-1:0] filt_err_wide = filt_prod_shifted[T_W-1:0];
  wire filt_err_hi = filt_err_wide > $signed({{(T_W - P_W) {1'b0}}, E_MAX});
  wire filt_err_lo = filt_err_wide < $signed({{(T_W - P_W) {1'b1}}, E_MIN});
  wire [ERR_W-1:0] filt_err_sat = filt_err_hi ? E_MAX[ERR_W-1:0] : filt_err_lo ? E_MIN[ERR_W-1:0] :
      filt_err_wide[ERR_W-1:0];

  // integrator updates
  wire signed [T_W-1:0] filt_f_wide = {{(T_W - F_W) {filt_f_q[F_W-1]}}, filt_f_q};
  wire signed [T_W-1:0] filt_r_wide = {{(T_W - R_W) {filt_r_q[R_W-1]}}, filt_r_q};
  wire signed [T_W-1:0] filt_term = filt_prod_shifted[T_W-1:0];
  wire signed [T_W-1:0] filt_f_sum = filt_f_part_q + filt_r_wide;
  wire signed [T_W-1:0] filt_r_sum = filt_r_wide + filt_term_q;
  wire signed [T_W-1:0] filt_f_new = clamp(filt_f_sum, F_MAX, F_MIN);
  wire signed [T_W-1:0] filt_r_new = clamp(filt_r_sum, R_MAX, R_MIN);
  wire filt_f_sat = (filt_f_new != filt_f_sum);
  wire filt_r_sat = (filt_r_new != filt_r_sum);

  // NCO word
  wire signed [T_W-1:0] filt_word_wide = round_shift(filt_word_sum_q, FRAC_W[6:0]);
  wire signed [T_W-1:0] filt_word_new = clamp(filt_word_wide, W_MAX, W_MIN);
  wire filt_word_sat = (filt_word_new != filt_word_wide);

  // Rate rescale on a dump length change. The two directions stay apart, because one rounding
  // shifter followed by the clamp made the deepest path of the filter.
  wire [3:0] filt_up = filt_next_log2_q - filt_dump_log2_q;
  wire [3:0] filt_down = filt_dump_log2_q - filt_next_log2_q;
  wire signed [T_W-1:0] filt_r_avg_wide = {{(T_W - R_W) {filt_r_avg_q[R_W-1]}}, filt_r_avg_q};
  wire signed [T_W-1:0] filt_rescale_in = (filt_state_q == ST_RATE) ? filt_r_avg_wide : filt_r_wide;
  wire signed [T_W-1:0] filt_r_up = filt_rescale_in <<< filt_up;
  wire signed [T_W-1:0] filt_r_up_sat = clamp(filt_r_up, R_MAX, R_MIN);
  // verilator lint_off UNUSEDSIGNAL
  // a right shift cannot leave the rate width
  wire signed [T_W-1:0] filt_r_down = round_shift(filt_rescale_in, {3'b000, filt_down});
  // verilator lint_on UNUSEDSIGNAL
  wire filt_rescale_up = (filt_next_log2_q > filt_dump_log2_q);
  wire filt_rescale_down = (filt_next_log2_q < filt_dump_log2_q);
  wire signed [T_W-1:0] filt_rescaled = filt_rescale_up ? filt_r_up_sat :
      filt_rescale_down ? filt_r_down : filt_rescale_in;

  // Rate average over about 2^16 samples, loaded into r when the coefficients change. A wide loop
  // leaves a noisy rate behind, which a narrow loop would otherwise take as a rate step and slip.
  wire [6:0] filt_avg_shift = {2'b00, RATE_AVG_LOG2} - {3'b000, filt_next_log2_q};
  // verilator lint_off UNUSEDSIGNAL
  // an average of rates stays within the rate width
  wire signed [T_W-1:0] filt_avg_new = filt_rescaled + round_shift(
      filt_r_wide - filt_rescaled, filt_avg_shift
  );
  // verilator lint_on UNUSEDSIGNAL

  // Samples averaged since the last preset, step or set change, held at the full averaging time
  // of eight average time constants. A younger average still leans on where it started.
  wire [AVG_AGE_W-1:0] filt_avg_age_sum = filt_avg_age_q + ({{(AVG_AGE_W - 1) {1'b0}}, 1'b1} <<
      filt_dump_log2_q);
  wire filt_avg_full = (filt_avg_age_q == AVG_FULL);
  wire [AVG_AGE_W-1:0] filt_avg_age_next = (filt_avg_age_sum >= AVG_FULL) ? AVG_FULL :
      filt_avg_age_sum;

  // step of the frequency integrator
  wire signed [T_W-1:0] filt_step_sum = filt_f_wide +
      {{(T_W - WORD_W - FRAC_W) {filt_step_q[WORD_W-1]}}, filt_step_q, {FRAC_W{1'b0}}};
  wire signed [T_W-1:0] filt_step_new = clamp(filt_step_sum, F_MAX, F_MIN);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filt_state_q        <= ST_IDLE;
      filt_out_index_q    <= 2'd0;
      filt_f_q            <= {F_W{1'b0}};
      filt_r_q            <= {R_W{1'b0}};
      filt_f_part_q       <= {T_W{1'b0}};
      filt_word_sum_q     <= {T_W{1'b0}};
      filt_err_q          <= {ERR_W{1'b0}};
      filt_norm_q         <= 5'd0;
      filt_dump_log2_q    <= 4'd3;
      filt_step_pending_q <= 1'b0;
      filt_step_q         <= {WORD_W{1'b0}};
      filt_r_avg_q        <= {R_W{1'b0}};
      filt_avg_age_q      <= {AVG_AGE_W{1'b0}};
      filt_term_q         <= {T_W{1'b0}};
      filt_term_index_q   <= 2'd0;
      filt_term_valid_q   <= 1'b0;
      filt_coef_q         <= 66'd0;
      filt_coef_change_q  <= 1'b0;
      filt_req_q          <= 1'b0;
      filt_word_q         <= {WORD_W{1'b0}};
      filt_sat_q          <= 1'b0;
    end else begin
      filt_req_q <= 1'b0;
      filt_sat_q <= 1'b0;
      filt_term_valid_q <= 1'b0;

      if (step_req) begin
        filt_step_pending_q <= 1'b1;
        filt_step_q         <= step_word;
      end

      if (filt_prod_valid) begin
        filt_out_index_q <= filt_out_index_q + 2'd1;
      end

      if (preset_req) begin
        // a preset aborts any update in flight
        filt_state_q        <= ST_IDLE;
        filt_f_q            <= {preset_word, {FRAC_W{1'b0}}};
        filt_r_q            <= {R_W{1'b0}};
        filt_r_avg_q        <= {R_W{1'b0}};
        filt_avg_age_q      <= {AVG_AGE_W{1'b0}};
        filt_step_pending_q <= 1'b0;
        filt_req_q          <= 1'b1;
        filt_word_q         <= preset_word;
      end else begin
        case (filt_state_q)
          ST_IDLE: begin
            if (filt_mul_valid) begin
              filt_state_q       <= ST_WAIT_ERR;
              filt_out_index_q   <= 2'd0;
              filt_norm_q        <= recip_norm;
              filt_dump_log2_q   <= dump_log2;
              filt_coef_q        <= {coef_k3, coef_k2, coef_k1};
              filt_coef_change_q <= ({coef_k3, coef_k2, coef_k1} != filt_coef_q);
            end else if (filt_step_pending_q && !step_req) begin
              filt_step_pending_q <= 1'b0;
              filt_avg_age_q      <= {AVG_AGE_W{1'b0}};
              filt_f_q            <= filt_step_new[F_W-1:0];
              filt_sat_q          <= (filt_step_new != filt_step_sum);
              filt_word_sum_q     <= filt_step_new;
              filt_state_q        <= ST_WORD;
            end
          end
          ST_WAIT_ERR: begin
            if (filt_prod_valid) begin
              filt_err_q   <= filt_err_sat;
              filt_sat_q   <= filt_err_hi | filt_err_lo;
              filt_state_q <= ST_K1;
            end
          end
          ST_K1:   filt_state_q <= ST_K2;
          ST_K2:   filt_state_q <= ST_K3;
          ST_K3:   filt_state_q <= ST_WAIT_PROD;
          ST_WAIT_PROD: begin
            // aligned products are registered first, then added
            if (filt_prod_valid) begin
              filt_term_q       <= filt_term;
              filt_term_index_q <= filt_out_index_q;
              filt_term_valid_q <= 1'b1;
            end
            if (filt_term_valid_q) begin
              case (filt_term_index_q)
                2'd1: filt_word_sum_q <= filt_f_wide + filt_term_q;
                2'd2: filt_f_part_q <= filt_f_wide + filt_term_q;
                default: begin
                  filt_f_q     <= filt_f_new[F_W-1:0];
                  filt_r_q     <= filt_r_new[R_W-1:0];
                  filt_sat_q   <= filt_f_sat | filt_r_sat;
                  filt_state_q <= ST_WORD;
                end
              endcase
            end
          end
          ST_WORD: begin
            filt_req_q  <= 1'b1;
            filt_word_q <= filt_word_new[WORD_W-1:0];
            filt_sat_q  <= filt_word_sat;
            if (filt_rescale_up) begin
              filt_r_q   <= filt_r_up_sat[R_W-1:0];
              filt_sat_q <= filt_word_sat | (filt_r_up_sat != filt_r_up);
            end else if (filt_rescale_down) begin
              filt_r_q <= filt_r_down[R_W-1:0];
            end
            filt_state_q <= ST_RATE;
          end
          ST_RATE: begin
            filt_r_avg_q   <= filt_avg_new[R_W-1:0];
            filt_avg_age_q <= filt_avg_age_next;
            if (filt_coef_change_q) begin
              filt_avg_age_q <= {AVG_AGE_W{1'b0}};
              if (filt_avg_full) begin
                filt_r_q <= filt_avg_new[R_W-1:0];
              end
            end
            filt_dump_log2_q <= filt_next_log2_q;
            filt_state_q     <= ST_IDLE;
          end
          default: filt_state_q <= ST_IDLE;
        endcase
      end
    end
  end

  assign nco_req = filt_req_q;
  assign nco_req_word = filt_word_q;
  assign filt_err = filt_err_q;
  assign filt_freq = filt_f_q[F_W-1:FRAC_W];
  // The rate readout is the average, because r ripples with any modulation left in the error.
  assign filt_rate = filt_r_avg_q[R_W-1:16];
  assign evt_sat = filt_sat_q;

endmodule
