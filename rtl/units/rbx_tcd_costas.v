// Costas detector and loop of the telecommand subcarrier
//
// Both arms are summed over segments that end at a symbol start or after 1024 samples, so a segment
// never spans two symbols. Each segment is scaled by 2^-seg_shift, and sign(I) times Q goes to the loop,
// normalized by the amplitude of the segments that are a whole symbol or 1024 samples long. The loop
// output is the subcarrier word, carrier-aided through cpll_freq times the aid ratio. At high SNR the
// first errors after a start step the subcarrier phase directly, so the loop starts near zero phase
// error.
module rbx_tcd_costas (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        costas_en,
    input  wire        costas_hold,
    input  wire        arm_valid,
    input  wire [16:0] arm_i,
    input  wire [16:0] arm_q,
    input  wire        sym_start,
    input  wire [ 2:0] seg_shift,
    input  wire [39:0] costas_nominal,
    input  wire        costas_aid_en,
    input  wire [23:0] costas_aid_ratio,
    input  wire [39:0] cpll_freq,
    input  wire [21:0] costas_k1,
    input  wire [21:0] costas_k2,
    input  wire [ 3:0] costas_amp_shift,
    input  wire [23:0] costas_amp_floor,
    output wire [39:0] costas_freq,
    output wire [39:0] costas_phase_step,
    output wire        costas_phase_step_valid,
    output wire [23:0] costas_amplitude,
    output wire        costas_sat,
    input  wire        costas_mul_blocked,
    output wire        costas_mul_busy,
    output wire        costas_mul_claim,
    output wire [39:0] costas_mul_a,
    output wire [23:0] costas_mul_b,
    input  wire [63:0] costas_mul_p
);

  // verilator lint_off UNUSEDPARAM
  // the include file defines more names than this module uses
  `include "rbx_tcd_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer AW = RBX_TCD_ARM_W;
  localparam integer GW = RBX_TCD_SEG_ACC_W;
  localparam integer DW = RBX_TCD_DUMP_W;
  localparam integer CW = 11;
  localparam [CW-1:0] SEG_FULL = RBX_TCD_SEG_LEN[CW-1:0];
  localparam signed [GW-1:0] DUMP_MAX = (1 <<< (DW - 1)) - 1;
  localparam signed [GW-1:0] DUMP_MIN = -(1 <<< (DW - 1));

  // convergent right shift by 3 to 5
  function automatic signed [GW-1:0] seg_round(input signed [GW-1:0] value, input [2:0] shift_code);
    reg signed [GW-1:0] quo;
    reg [GW-1:0] rem;
    reg [GW-1:0] half;
    integer shift;
    begin
      shift = {29'd0, shift_code};
      quo   = value >>> shift;
      rem   = value & ((({{(GW - 1) {1'b0}}, 1'b1}) << shift) - 1'b1);
      half  = {{(GW - 1) {1'b0}}, 1'b1} << (shift - 1);
      if (rem > half || (rem == half && quo[0])) quo = quo + 1'b1;
      seg_round = quo;
    end
  endfunction

  function automatic signed [DW-1:0] seg_limit(input signed [GW-1:0] value);
    begin
      if (value > DUMP_MAX) seg_limit = DUMP_MAX[DW-1:0];
      else if (value < DUMP_MIN) seg_limit = DUMP_MIN[DW-1:0];
      else seg_limit = value[DW-1:0];
    end
  endfunction

  // segments
  wire signed [GW-1:0] costas_arm_i = {{(GW - AW) {arm_i[AW-1]}}, arm_i};
  wire signed [GW-1:0] costas_arm_q = {{(GW - AW) {arm_q[AW-1]}}, arm_q};
  reg signed [GW-1:0] costas_acc_i_q;
  reg signed [GW-1:0] costas_acc_q_q;
  reg signed [GW-1:0] costas_sum_i_q;
  reg signed [GW-1:0] costas_sum_q_q;
  reg [CW-1:0] costas_count_q;
  reg costas_from_start_q;
  reg costas_dump_q;
  reg costas_full_q;
  wire costas_close = arm_valid & (sym_start | (costas_count_q == SEG_FULL));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      costas_acc_i_q      <= {GW{1'b0}};
      costas_acc_q_q      <= {GW{1'b0}};
      costas_sum_i_q      <= {GW{1'b0}};
      costas_sum_q_q      <= {GW{1'b0}};
      costas_count_q      <= {CW{1'b0}};
      costas_from_start_q <= 1'b0;
      costas_dump_q       <= 1'b0;
      costas_full_q       <= 1'b0;
    end else if (!costas_en) begin
      costas_acc_i_q      <= {GW{1'b0}};
      costas_acc_q_q      <= {GW{1'b0}};
      costas_sum_i_q      <= {GW{1'b0}};
      costas_sum_q_q      <= {GW{1'b0}};
      costas_count_q      <= {CW{1'b0}};
      costas_from_start_q <= 1'b0;
      costas_dump_q       <= 1'b0;
      costas_full_q       <= 1'b0;
    end else begin
      costas_dump_q <= 1'b0;
      if (costas_close) begin
        costas_dump_q       <= (costas_count_q != {CW{1'b0}});
        costas_full_q       <= (costas_count_q == SEG_FULL) | (sym_start & costas_from_start_q);
        costas_sum_i_q      <= costas_acc_i_q;
        costas_sum_q_q      <= costas_acc_q_q;
        costas_acc_i_q      <= costas_arm_i;
        costas_acc_q_q      <= costas_arm_q;
        costas_count_q      <= {{(CW - 1) {1'b0}}, 1'b1};
        costas_from_start_q <= sym_start;
      end else if (arm_valid) begin
        costas_acc_i_q <= costas_acc_i_q + costas_arm_i;
        costas_acc_q_q <= costas_acc_q_q + costas_arm_q;
        costas_count_q <= costas_count_q + 1'b1;
      end
    end
  end

  // scaled segment and detector input
  wire signed [GW-1:0] costas_round_i = seg_round(costas_sum_i_q, seg_shift);
  wire signed [GW-1:0] costas_round_q = seg_round(costas_sum_q_q, seg_shift);
  reg signed [DW-1:0] costas_i_q;
  reg signed [DW-1:0] costas_q_q;
  reg costas_scaled_q;
  reg costas_amp_update_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      costas_i_q          <= {DW{1'b0}};
      costas_q_q          <= {DW{1'b0}};
      costas_scaled_q     <= 1'b0;
      costas_amp_update_q <= 1'b0;
    end else begin
      costas_scaled_q <= costas_dump_q & costas_en;
      if (costas_dump_q) begin
        costas_i_q          <= seg_limit(costas_round_i);
        costas_q_q          <= seg_limit(costas_round_q);
        costas_amp_update_q <= costas_full_q;
      end
    end
  end

  wire [DW:0] costas_q_ext = {costas_q_q[DW-1], costas_q_q};
  wire [DW:0] costas_error = costas_i_q[DW-1] ? -costas_q_ext : costas_q_ext;
  wire [DW-1:0] costas_abs_i = costas_i_q[DW-1] ? -costas_i_q : costas_i_q;
  wire [DW-1:0] costas_abs_q = costas_q_q[DW-1] ? -costas_q_q : costas_q_q;
  wire [DW-1:0] costas_amp_in = (costas_i_q == DUMP_MIN[DW-1:0]) ? DUMP_MAX[DW-1:0] : costas_abs_i;

  // Start value of the amplitude: max + min / 4 of abs(I) and abs(Q), within -12 and +3 percent of
  // the magnitude, so the load does not depend on the subcarrier phase.
  wire [DW-1:0] costas_big = (costas_abs_i > costas_abs_q) ? costas_abs_i : costas_abs_q;
  wire [DW-1:0] costas_small = (costas_abs_i > costas_abs_q) ? costas_abs_q : costas_abs_i;

  // loop
  // verilator lint_off UNUSEDSIGNAL
  // the error, reciprocal, integrator and the unused soft value are only observed by the testbench
  wire costas_update;
  wire [23:0] costas_err;
  wire costas_err_live;
  wire [23:0] costas_recip;
  wire [63:0] costas_integ;
  wire [5:0] costas_soft;
  wire costas_soft_valid;
  // verilator lint_on UNUSEDSIGNAL

  // Two rounds of eight errors after a start step the subcarrier phase, by 2^40 / (2 pi) words per
  // radian. A segment that ends at a symbol start is dumped a clock before the symbol, so the loop
  // waits two clocks for the DTTL to take the shared multiplier first.
  rbx_tcd_loop #(
      .PRESETS    (2),
      .PRESET_GAIN(2670177),
      .MUL_WAIT   (2)
  ) u_loop (
      .clk                  (clk),
      .rst_n                (rst_n),
      .loop_en              (costas_en),
      .loop_hold            (costas_hold),
      .dump_valid           (costas_scaled_q),
      .dump_amp_update      (costas_amp_update_q),
      .dump_error           (costas_error),
      .dump_amp             (costas_amp_in),
      .dump_start_big       (costas_big),
      .dump_start_small     (costas_small),
      .dump_scale           ({DW{1'b0}}),
      .loop_nominal         (costas_nominal),
      .loop_k1              (costas_k1),
      .loop_k2              (costas_k2),
      .loop_aid_en          (costas_aid_en),
      .loop_aid_ratio       (costas_aid_ratio),
      .cpll_freq            (cpll_freq),
      .loop_amp_shift       (costas_amp_shift),
      .loop_amp_floor       (costas_amp_floor),
      .loop_freq            (costas_freq),
      .loop_phase_step      (costas_phase_step),
      .loop_phase_step_valid(costas_phase_step_valid),
      .loop_update          (costas_update),
      .loop_amplitude       (costas_amplitude),
      .loop_error           (costas_err),
      .loop_error_live      (costas_err_live),
      .loop_recip           (costas_recip),
      .loop_integ           (costas_integ),
      .loop_soft            (costas_soft),
      .loop_soft_valid      (costas_soft_valid),
      .loop_sat             (costas_sat),
      .loop_mul_blocked     (costas_mul_blocked),
      .loop_mul_busy        (costas_mul_busy),
      .loop_mul_claim       (costas_mul_claim),
      .loop_mul_a           (costas_mul_a),
      .loop_mul_b           (costas_mul_b),
      .loop_mul_p           (costas_mul_p)
  );

endmodule
