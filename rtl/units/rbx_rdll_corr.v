// Ranging early, prompt and late correlators and per-chip Q integrals
//
// Each 8 Msps sample of Q is correlated with three replica values, taken from the NCO phase plus or
// minus half the early-late spacing. A replica value near a chip edge comes from the band-limited step
// table, indexed by the distance from the nearest edge and interpolated, so the sampled correlation
// follows the continuous one whatever the arrival phase. The three taps share one table and one
// multiplier on consecutive clocks. The Q samples of each chip are also summed without the replica sign.
module rbx_rdll_corr (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        corr_en,
    input  wire        corr_quarter,
    input  wire [ 3:0] corr_d,
    input  wire        wo_valid,
    input  wire [15:0] wo_q,
    input  wire [39:0] code_phase,
    input  wire        chip_prev,
    input  wire        chip,
    input  wire        chip_next,
    input  wire        chip_end,
    input  wire [35:0] comp_phase,
    output wire        dump_valid,
    output wire [19:0] dump_early,
    output wire [19:0] dump_prompt,
    output wire [19:0] dump_late,
    output wire        fold_valid,
    output wire [23:0] fold_q,
    output wire [35:0] fold_phase,
    output wire        fold_sat
);

  // verilator lint_off UNUSEDPARAM
  // the include file defines more names than this module uses
  `include "rbx_rdll_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer PW = RBX_RDLL_POS_W;
  localparam integer REP_W = RBX_RDLL_REP_W;
  localparam integer ONE = 1 << RBX_RDLL_REP_FRAC;
  localparam integer PROD_W = 16 + REP_W;
  localparam integer ACC_W = PROD_W + RBX_RDLL_D_MAX + 1;
  localparam integer DW = RBX_RDLL_DUMP_W;
  localparam integer FW = RBX_RDLL_FOLD_W;
  localparam [1:0] TAP_EARLY = 2'd1;
  localparam [1:0] TAP_PROMPT = 2'd2;
  localparam [1:0] TAP_LATE = 2'd3;
  localparam integer META_W = 2 + 1 + 16;

  // sample capture, chip phase rounded to 2^-15 chip
  wire        corr_take = corr_en & wo_valid;
  reg  [PW:0] corr_pos_q;
  reg         corr_prev_q;
  reg         corr_cur_q;
  reg         corr_next_q;
  reg  [15:0] corr_q_q;
  reg         corr_last_q;
  reg  [ 9:0] corr_count_q;
  wire [ 9:0] corr_count_end = (10'd1 << corr_d) - 10'd1;
  wire        corr_count_last = (corr_count_q >= corr_count_end);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_pos_q   <= {(PW + 1) {1'b0}};
      corr_prev_q  <= 1'b0;
      corr_cur_q   <= 1'b0;
      corr_next_q  <= 1'b0;
      corr_q_q     <= 16'd0;
      corr_last_q  <= 1'b0;
      corr_count_q <= 10'd0;
    end else if (!corr_en) begin
      corr_count_q <= 10'd0;
      corr_last_q  <= 1'b0;
    end else if (corr_take) begin
      corr_pos_q   <= {1'b0, code_phase[39:40-PW]} + {{PW{1'b0}}, code_phase[39-PW]};
      corr_prev_q  <= chip_prev;
      corr_cur_q   <= chip;
      corr_next_q  <= chip_next;
      corr_q_q     <= wo_q;
      corr_last_q  <= corr_count_last;
      corr_count_q <= corr_count_last ? 10'd0 : corr_count_q + 10'd1;
    end
  end

  // tap sequence: early, prompt, late on the three clocks after a sample
  reg [2:0] corr_tap_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_tap_q <= 3'd0;
    end else begin
      corr_tap_q <= {corr_tap_q[1:0], corr_take};
    end
  end

  wire [1:0] corr_tap = corr_tap_q[0] ? TAP_EARLY : corr_tap_q[1] ? TAP_PROMPT : corr_tap_q[2] ? TAP_LATE : 2'd0;

  // edge distance
  wire signed [PW+2:0] corr_half = corr_quarter ? (18'sd1 << (PW - 3)) : (18'sd1 << (PW - 2));
  wire signed [PW+2:0] corr_offset = (corr_tap == TAP_EARLY) ? corr_half :
      (corr_tap == TAP_LATE) ? -corr_half : {(PW + 3) {1'b0}};
  wire signed [PW+2:0] corr_pos = $signed({2'b00, corr_pos_q}) + corr_offset;
  wire corr_upper = (corr_pos >= (18'sd1 << (PW - 1)));
  wire signed [PW+2:0] corr_dist = corr_upper ? corr_pos - (18'sd1 << PW) : corr_pos;
  wire [PW+2:0] corr_mag_full = corr_dist[PW+2] ? -corr_dist : corr_dist;
  wire [PW-2:0] corr_mag = corr_mag_full[PW-1] ? {(PW - 1) {1'b1}} : corr_mag_full[PW-2:0];
  wire corr_before = corr_upper ? corr_cur_q : corr_prev_q;
  wire corr_after = corr_upper ? corr_next_q : corr_cur_q;

  // stage 1: table index
  reg [8:0] corr_index_s1;
  reg [4:0] corr_frac_s1;
  reg corr_neg_s1;
  reg corr_same_s1;
  reg corr_after_s1;
  reg [META_W-1:0] corr_meta_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_index_s1 <= 9'd0;
      corr_frac_s1  <= 5'd0;
      corr_neg_s1   <= 1'b0;
      corr_same_s1  <= 1'b0;
      corr_after_s1 <= 1'b0;
      corr_meta_s1  <= {META_W{1'b0}};
    end else begin
      corr_index_s1 <= corr_mag[PW-2:5];
      corr_frac_s1  <= corr_mag[4:0];
      corr_neg_s1   <= corr_dist[PW+2];
      corr_same_s1  <= (corr_before == corr_after);
      corr_after_s1 <= corr_after;
      corr_meta_s1  <= {corr_tap, corr_last_q, corr_q_q};
    end
  end

  // stage 2: table
  wire [20:0] corr_rom_data;

  rbx_rdll_edge_rom u_edge_rom (
      .index(corr_index_s1),
      .data (corr_rom_data)
  );

  reg [13:0] corr_value_s2;
  reg [6:0] corr_slope_s2;
  reg [4:0] corr_frac_s2;
  reg [2:0] corr_flags_s2;
  reg [META_W-1:0] corr_meta_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_value_s2 <= 14'd0;
      corr_slope_s2 <= 7'd0;
      corr_frac_s2  <= 5'd0;
      corr_flags_s2 <= 3'd0;
      corr_meta_s2  <= {META_W{1'b0}};
    end else begin
      corr_value_s2 <= corr_rom_data[20:7];
      corr_slope_s2 <= corr_rom_data[6:0];
      corr_frac_s2  <= corr_frac_s1;
      corr_flags_s2 <= {corr_neg_s1, corr_same_s1, corr_after_s1};
      corr_meta_s2  <= corr_meta_s1;
    end
  end

  // stages 3 and 4: interpolation between table points
  wire [15:0] corr_interp_p;

  rbx_mul #(
      .A_W(8),
      .B_W(8),
      .STAGES(2)
  ) u_interp_mul (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(1'b0),
      .a({1'b0, corr_slope_s2}),
      .b({3'b000, corr_frac_s2}),
      // verilator lint_off PINCONNECTEMPTY
      .out_valid(),
      // verilator lint_on PINCONNECTEMPTY
      .p(corr_interp_p)
  );

  reg [13:0] corr_value_s3;
  reg [13:0] corr_value_s4;
  reg [2:0] corr_flags_s3;
  reg [2:0] corr_flags_s4;
  reg [META_W-1:0] corr_meta_s3;
  reg [META_W-1:0] corr_meta_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_value_s3 <= 14'd0;
      corr_value_s4 <= 14'd0;
      corr_flags_s3 <= 3'd0;
      corr_flags_s4 <= 3'd0;
      corr_meta_s3  <= {META_W{1'b0}};
      corr_meta_s4  <= {META_W{1'b0}};
    end else begin
      corr_value_s3 <= corr_value_s2;
      corr_value_s4 <= corr_value_s3;
      corr_flags_s3 <= corr_flags_s2;
      corr_flags_s4 <= corr_flags_s3;
      corr_meta_s3  <= corr_meta_s2;
      corr_meta_s4  <= corr_meta_s3;
    end
  end

  // The fraction has 5 bits, so the rise is rounded half to even at bit 5.
  wire [10:0] corr_rise_trunc = corr_interp_p[15:5];
  wire corr_rise_up = corr_interp_p[4] & ((|corr_interp_p[3:0]) | corr_interp_p[5]);
  wire [14:0] corr_mag_value = {1'b0, corr_value_s4} + {4'd0, corr_rise_trunc} + {14'd0, corr_rise_up};
  wire [14:0] corr_step = (corr_mag_value > ONE[14:0]) ? ONE[14:0] : corr_mag_value;
  wire corr_neg_s4 = corr_flags_s4[2];
  wire corr_same_s4 = corr_flags_s4[1];
  wire corr_after_s4 = corr_flags_s4[0];

  // stage 5: replica value, +1 = 2^13
  reg signed [REP_W-1:0] corr_rep_s5;
  reg [META_W-1:0] corr_meta_s5;
  wire signed [REP_W-1:0] corr_one = ONE[REP_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_rep_s5  <= {REP_W{1'b0}};
      corr_meta_s5 <= {META_W{1'b0}};
    end else begin
      if (corr_same_s4) corr_rep_s5 <= corr_after_s4 ? corr_one : -corr_one;
      else if (corr_after_s4 ^ corr_neg_s4) corr_rep_s5 <= $signed(corr_step);
      else corr_rep_s5 <= -$signed(corr_step);
      corr_meta_s5 <= corr_meta_s4;
    end
  end

  // stages 6 to 8: Q times replica
  wire signed [PROD_W-1:0] corr_prod;

  rbx_mul #(
      .A_W(16),
      .B_W(REP_W),
      .STAGES(3)
  ) u_corr_mul (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(1'b0),
      .a(corr_meta_s5[15:0]),
      .b(corr_rep_s5),
      // verilator lint_off PINCONNECTEMPTY
      .out_valid(),
      // verilator lint_on PINCONNECTEMPTY
      .p(corr_prod)
  );

  reg [2:0] corr_tag_s6;
  reg [2:0] corr_tag_s7;
  reg [2:0] corr_tag_s8;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_tag_s6 <= 3'd0;
      corr_tag_s7 <= 3'd0;
      corr_tag_s8 <= 3'd0;
    end else begin
      corr_tag_s6 <= corr_meta_s5[18:16];
      corr_tag_s7 <= corr_tag_s6;
      corr_tag_s8 <= corr_tag_s7;
    end
  end

  wire [1:0] corr_tag = corr_tag_s8[2:1];
  wire corr_tag_last = corr_tag_s8[0];

  // Convergent shift of a dump sum. It needs no clamp, because a product is at most 2^15 x 2^14 in
  // size, so a dump is at most 2^18 after the shift and fits DW bits.
  function automatic [DW-1:0] dump_scale(input signed [ACC_W-1:0] sum, input [3:0] d);
    reg signed [ACC_W-1:0] quo;
    reg [ACC_W-1:0] rem;
    reg [ACC_W-1:0] half;
    integer shift;
    begin
      shift = 11 + {28'd0, d};
      quo   = sum >>> shift;
      rem   = sum & ((({{(ACC_W - 1) {1'b0}}, 1'b1}) << shift) - 1'b1);
      half  = {{(ACC_W - 1) {1'b0}}, 1'b1} << (shift - 1);
      if (rem > half || (rem == half && quo[0])) quo = quo + 1'b1;
      dump_scale = quo[DW-1:0];
    end
  endfunction

  // Accumulators in two halves. The carry out of the low half is held and added into the high half
  // with the tap's next product, so no clock carries a full-width sum. In the clock after a dump's
  // last product the held carry is folded in and the sum moves to the raw register, and the dump is
  // scaled a clock later.
  localparam integer LO_W = ACC_W / 2;
  localparam integer HI_W = ACC_W - LO_W;

  wire signed [ACC_W-1:0] corr_prod_ext = {{(ACC_W - PROD_W) {corr_prod[PROD_W-1]}}, corr_prod};
  reg [1:0] corr_flush_q;
  reg corr_raw_valid;
  wire [3*ACC_W-1:0] corr_raw_all;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_flush_q   <= 2'd0;
      corr_raw_valid <= 1'b0;
    end else begin
      corr_flush_q   <= (corr_en && corr_tag_last) ? corr_tag : 2'd0;
      corr_raw_valid <= corr_en && (corr_flush_q == TAP_LATE);
    end
  end

  genvar tap;
  generate
    for (tap = 1; tap <= 3; tap = tap + 1) begin : g_acc
      localparam [1:0] TAP = tap;
      reg [LO_W-1:0] corr_acc_lo;
      reg [HI_W-1:0] corr_acc_hi;
      reg corr_acc_carry;
      reg [ACC_W-1:0] corr_raw;
      wire [LO_W:0] corr_lo_sum = {1'b0, corr_acc_lo} + {1'b0, corr_prod_ext[LO_W-1:0]};
      wire [HI_W-1:0] corr_hi_sum = corr_acc_hi + corr_prod_ext[ACC_W-1:LO_W] +
          {{(HI_W - 1) {1'b0}}, corr_acc_carry};
      wire [HI_W-1:0] corr_hi_final = corr_acc_hi + {{(HI_W - 1) {1'b0}}, corr_acc_carry};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          corr_acc_lo    <= {LO_W{1'b0}};
          corr_acc_hi    <= {HI_W{1'b0}};
          corr_acc_carry <= 1'b0;
          corr_raw       <= {ACC_W{1'b0}};
        end else if (!corr_en) begin
          corr_acc_lo    <= {LO_W{1'b0}};
          corr_acc_hi    <= {HI_W{1'b0}};
          corr_acc_carry <= 1'b0;
        end else if (corr_flush_q == TAP) begin
          corr_raw       <= {corr_hi_final, corr_acc_lo};
          corr_acc_lo    <= {LO_W{1'b0}};
          corr_acc_hi    <= {HI_W{1'b0}};
          corr_acc_carry <= 1'b0;
        end else if (corr_tag == TAP) begin
          corr_acc_lo    <= corr_lo_sum[LO_W-1:0];
          corr_acc_hi    <= corr_hi_sum;
          corr_acc_carry <= corr_lo_sum[LO_W];
        end
      end

      assign corr_raw_all[(tap-1)*ACC_W+:ACC_W] = corr_raw;
    end
  endgenerate

  wire signed [ACC_W-1:0] corr_raw_early = corr_raw_all[0+:ACC_W];
  wire signed [ACC_W-1:0] corr_raw_prompt = corr_raw_all[ACC_W+:ACC_W];
  wire signed [ACC_W-1:0] corr_raw_late = corr_raw_all[2*ACC_W+:ACC_W];
  // The scale takes d from a register, one copy for each tap to keep the fan-out of the shift low.
  // The active d changes at a dump boundary, after reset or while the DLL is off, so a copy one
  // clock old is still the d of the dump in flight.
  reg [3:0] corr_d_early_q;
  reg [3:0] corr_d_prompt_q;
  reg [3:0] corr_d_late_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_d_early_q  <= 4'd0;
      corr_d_prompt_q <= 4'd0;
      corr_d_late_q   <= 4'd0;
    end else begin
      corr_d_early_q  <= corr_d;
      corr_d_prompt_q <= corr_d;
      corr_d_late_q   <= corr_d;
    end
  end

  reg [DW-1:0] corr_dump_early;
  reg [DW-1:0] corr_dump_prompt;
  reg [DW-1:0] corr_dump_late;
  reg corr_dump_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_dump_early  <= {DW{1'b0}};
      corr_dump_prompt <= {DW{1'b0}};
      corr_dump_late   <= {DW{1'b0}};
      corr_dump_valid  <= 1'b0;
    end else begin
      corr_dump_valid <= corr_raw_valid & corr_en;
      if (corr_raw_valid) begin
        corr_dump_early  <= dump_scale(corr_raw_early, corr_d_early_q);
        corr_dump_prompt <= dump_scale(corr_raw_prompt, corr_d_prompt_q);
        corr_dump_late   <= dump_scale(corr_raw_late, corr_d_late_q);
      end
    end
  end

  // per-chip Q integral, emitted at the first sample of the following chip
  reg corr_chip_seen_q;
  reg corr_primed_q;
  reg signed [FW-1:0] corr_fold_sum_q;
  reg [35:0] corr_sample_phase_q;
  reg corr_fold_valid_q;
  reg corr_fold_sat_q;
  reg [FW-1:0] corr_fold_q_q;
  reg [35:0] corr_fold_phase_q;
  wire corr_new_chip = corr_chip_seen_q | chip_end;
  wire signed [FW:0] corr_fold_next = {corr_fold_sum_q[FW-1], corr_fold_sum_q} + {{(FW - 15) {wo_q[15]}}, wo_q};
  wire corr_fold_over = (corr_fold_next[FW] != corr_fold_next[FW-1]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_chip_seen_q    <= 1'b0;
      corr_primed_q       <= 1'b0;
      corr_fold_sum_q     <= {FW{1'b0}};
      corr_sample_phase_q <= 36'd0;
      corr_fold_valid_q   <= 1'b0;
      corr_fold_sat_q     <= 1'b0;
      corr_fold_q_q       <= {FW{1'b0}};
      corr_fold_phase_q   <= 36'd0;
    end else begin
      corr_fold_valid_q <= 1'b0;
      corr_fold_sat_q   <= 1'b0;
      if (!corr_en) begin
        corr_chip_seen_q <= 1'b0;
        corr_primed_q    <= 1'b0;
        corr_fold_sum_q  <= {FW{1'b0}};
      end else if (corr_take) begin
        corr_chip_seen_q    <= 1'b0;
        corr_sample_phase_q <= comp_phase;
        if (corr_new_chip) begin
          corr_primed_q     <= 1'b1;
          corr_fold_valid_q <= corr_primed_q;
          corr_fold_q_q     <= corr_fold_sum_q;
          corr_fold_phase_q <= corr_sample_phase_q;
          corr_fold_sum_q   <= {{(FW - 16) {wo_q[15]}}, wo_q};
        end else if (corr_fold_over) begin
          corr_fold_sum_q <= corr_fold_next[FW] ? {1'b1, {(FW - 1) {1'b0}}} : {1'b0, {(FW - 1) {1'b1}}};
          corr_fold_sat_q <= 1'b1;
        end else begin
          corr_fold_sum_q <= corr_fold_next[FW-1:0];
        end
      end else if (chip_end) begin
        corr_chip_seen_q <= 1'b1;
      end
    end
  end

  assign dump_valid  = corr_dump_valid;
  assign dump_early  = corr_dump_early;
  assign dump_prompt = corr_dump_prompt;
  assign dump_late   = corr_dump_late;
  assign fold_valid  = corr_fold_valid_q;
  assign fold_q      = corr_fold_q_q;
  assign fold_phase  = corr_fold_phase_q;
  assign fold_sat    = corr_fold_sat_q;

endmodule
