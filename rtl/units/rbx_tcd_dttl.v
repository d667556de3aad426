// Symbol NCO, integrate-and-dump and DTTL of the telecommand demodulator
//
// The 40-bit symbol NCO advances on every clock, and a symbol starts with the first 1 Msps arm sample
// after it wraps. The I arm is summed over the symbol and from mid-symbol to mid-symbol, the Q arm over
// the symbol for the lock detector. At each symbol end the dumps are scaled by 2^-sym_shift, and the
// DTTL error (mid-symbol dump times half the sign change) goes to the loop, which also forms the soft bit.
module rbx_tcd_dttl (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        dttl_en,
    input  wire        dttl_hold,
    input  wire        arm_valid,
    input  wire [16:0] arm_i,
    input  wire [16:0] arm_q,
    input  wire [39:0] dttl_nominal,
    input  wire [ 3:0] dttl_shift,
    input  wire [21:0] dttl_k1,
    input  wire [21:0] dttl_k2,
    input  wire [ 3:0] dttl_amp_shift,
    input  wire [23:0] dttl_amp_floor,
    output wire        sym_start,
    output wire        sym_half,
    output wire        dump_valid,
    output wire [23:0] dump_i,
    output wire [23:0] dump_q,
    output wire [ 5:0] soft_bit,
    output wire        soft_valid,
    output wire [39:0] dttl_freq,
    output wire [23:0] dttl_amplitude,
    output wire [23:0] dttl_error,
    output wire        dttl_error_live,
    output wire        dttl_transition,
    output wire        dttl_sat,
    input  wire        dttl_mul_blocked,
    output wire        dttl_mul_busy,
    output wire        dttl_mul_claim,
    output wire [39:0] dttl_mul_a,
    output wire [23:0] dttl_mul_b,
    input  wire [63:0] dttl_mul_p
);

  // verilator lint_off UNUSEDPARAM
  // the include file defines more names than this module uses
  `include "rbx_tcd_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer AW = RBX_TCD_ARM_W;
  localparam integer SW = RBX_TCD_SYM_ACC_W;
  localparam integer DW = RBX_TCD_DUMP_W;
  localparam signed [SW-1:0] DUMP_MAX = (1 <<< (DW - 1)) - 1;
  localparam signed [SW-1:0] DUMP_MIN = -(1 <<< (DW - 1));

  // Convergent right shift by 3 to 9, with the round-up bit apart so that the shift and the
  // increment fall in different clocks.
  function automatic dump_up(input signed [SW-1:0] value, input [3:0] shift_code);
    reg [SW-1:0] rem;
    reg [SW-1:0] half;
    integer shift;
    begin
      shift   = {28'd0, shift_code};
      rem     = value & ((({{(SW - 1) {1'b0}}, 1'b1}) << shift) - 1'b1);
      half    = {{(SW - 1) {1'b0}}, 1'b1} << (shift - 1);
      dump_up = (rem > half) || (rem == half && value[shift]);
    end
  endfunction

  // Symbol NCO. The phase is summed in two halves with the carry registered between them, so the
  // upper half, and with it the wrap and the mid-symbol crossing, is one clock behind the lower half.
  // The wrap and the crossing are registered again before they close a dump, because the phase sum
  // and the wide accumulators do not fit one clock together, so a symbol starts with the first arm
  // sample from the second clock after the wrap.
  localparam integer PH = 20;
  wire [39:0] dttl_freq_now;
  reg [PH-1:0] dttl_phase_lo_q;
  reg [39-PH:0] dttl_phase_hi_q;
  reg [39-PH:0] dttl_freq_hi_q;
  reg dttl_phase_carry_q;
  wire [PH:0] dttl_phase_lo = {1'b0, dttl_phase_lo_q} + {1'b0, dttl_freq_now[PH-1:0]};
  wire [40-PH:0] dttl_phase_hi = {1'b0, dttl_phase_hi_q} + {1'b0, dttl_freq_hi_q} +
      {{(40 - PH) {1'b0}}, dttl_phase_carry_q};
  reg dttl_wrap_q;
  reg dttl_mid_q;
  reg dttl_wrap_pend_q;
  reg dttl_mid_pend_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dttl_phase_lo_q    <= {PH{1'b0}};
      dttl_phase_hi_q    <= {(40 - PH) {1'b0}};
      dttl_freq_hi_q     <= {(40 - PH) {1'b0}};
      dttl_phase_carry_q <= 1'b0;
      dttl_wrap_q        <= 1'b0;
      dttl_mid_q         <= 1'b0;
      dttl_wrap_pend_q   <= 1'b0;
      dttl_mid_pend_q    <= 1'b0;
    end else if (!dttl_en) begin
      dttl_phase_lo_q    <= {PH{1'b0}};
      dttl_phase_hi_q    <= {(40 - PH) {1'b0}};
      dttl_freq_hi_q     <= {(40 - PH) {1'b0}};
      dttl_phase_carry_q <= 1'b0;
      dttl_wrap_q        <= 1'b0;
      dttl_mid_q         <= 1'b0;
      dttl_wrap_pend_q   <= 1'b0;
      dttl_mid_pend_q    <= 1'b0;
    end else begin
      dttl_phase_lo_q    <= dttl_phase_lo[PH-1:0];
      dttl_phase_carry_q <= dttl_phase_lo[PH];
      dttl_freq_hi_q     <= dttl_freq_now[39:PH];
      dttl_phase_hi_q    <= dttl_phase_hi[39-PH:0];
      dttl_wrap_q        <= dttl_phase_hi[40-PH];
      dttl_mid_q         <= ~dttl_phase_hi_q[39-PH] & dttl_phase_hi[39-PH];
      dttl_wrap_pend_q   <= ~arm_valid & (dttl_wrap_pend_q | dttl_wrap_q);
      dttl_mid_pend_q    <= ~arm_valid & (dttl_mid_pend_q | dttl_mid_q);
    end
  end

  wire dttl_start = dttl_en & arm_valid & (dttl_wrap_pend_q | dttl_wrap_q);
  wire dttl_mid_start = dttl_en & arm_valid & (dttl_mid_pend_q | dttl_mid_q);

  // integrate and dump
  wire signed [SW-1:0] dttl_arm_i = {{(SW - AW) {arm_i[AW-1]}}, arm_i};
  wire signed [SW-1:0] dttl_arm_q = {{(SW - AW) {arm_q[AW-1]}}, arm_q};
  reg signed [SW-1:0] dttl_acc_i_q;
  reg signed [SW-1:0] dttl_acc_q_q;
  reg signed [SW-1:0] dttl_acc_m_q;
  reg signed [SW-1:0] dttl_sum_i_q;
  reg signed [SW-1:0] dttl_sum_q_q;
  reg signed [SW-1:0] dttl_sum_m_q;
  reg dttl_dump_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dttl_acc_i_q <= {SW{1'b0}};
      dttl_acc_q_q <= {SW{1'b0}};
      dttl_acc_m_q <= {SW{1'b0}};
      dttl_sum_i_q <= {SW{1'b0}};
      dttl_sum_q_q <= {SW{1'b0}};
      dttl_sum_m_q <= {SW{1'b0}};
      dttl_dump_q  <= 1'b0;
    end else if (!dttl_en) begin
      dttl_acc_i_q <= {SW{1'b0}};
      dttl_acc_q_q <= {SW{1'b0}};
      dttl_acc_m_q <= {SW{1'b0}};
      dttl_sum_i_q <= {SW{1'b0}};
      dttl_sum_q_q <= {SW{1'b0}};
      dttl_sum_m_q <= {SW{1'b0}};
      dttl_dump_q  <= 1'b0;
    end else begin
      dttl_dump_q <= dttl_start;
      if (dttl_start) begin
        dttl_sum_i_q <= dttl_acc_i_q;
        dttl_sum_q_q <= dttl_acc_q_q;
        dttl_acc_i_q <= dttl_arm_i;
        dttl_acc_q_q <= dttl_arm_q;
      end else if (arm_valid) begin
        dttl_acc_i_q <= dttl_acc_i_q + dttl_arm_i;
        dttl_acc_q_q <= dttl_acc_q_q + dttl_arm_q;
      end
      if (dttl_mid_start) begin
        dttl_sum_m_q <= dttl_acc_m_q;
        dttl_acc_m_q <= dttl_arm_i;
      end else if (arm_valid) begin
        dttl_acc_m_q <= dttl_acc_m_q + dttl_arm_i;
      end
    end
  end

  // Scaled dumps. The shift and the round-up bits are registered in the clock after the start, and
  // the rounded and limited dumps in the next one.
  reg signed [SW-1:0] dttl_quo_i_q;
  reg signed [SW-1:0] dttl_quo_q_q;
  reg signed [SW-1:0] dttl_quo_m_q;
  reg dttl_up_i_q;
  reg dttl_up_q_q;
  reg dttl_up_m_q;
  reg dttl_shift_go_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dttl_quo_i_q    <= {SW{1'b0}};
      dttl_quo_q_q    <= {SW{1'b0}};
      dttl_quo_m_q    <= {SW{1'b0}};
      dttl_up_i_q     <= 1'b0;
      dttl_up_q_q     <= 1'b0;
      dttl_up_m_q     <= 1'b0;
      dttl_shift_go_q <= 1'b0;
    end else begin
      dttl_shift_go_q <= dttl_dump_q & dttl_en;
      if (dttl_dump_q) begin
        dttl_quo_i_q <= dttl_sum_i_q >>> dttl_shift;
        dttl_quo_q_q <= dttl_sum_q_q >>> dttl_shift;
        dttl_quo_m_q <= dttl_sum_m_q >>> dttl_shift;
        dttl_up_i_q  <= dump_up(dttl_sum_i_q, dttl_shift);
        dttl_up_q_q  <= dump_up(dttl_sum_q_q, dttl_shift);
        dttl_up_m_q  <= dump_up(dttl_sum_m_q, dttl_shift);
      end
    end
  end

  wire signed [SW-1:0] dttl_round_i = dttl_quo_i_q + {{(SW - 1) {1'b0}}, dttl_up_i_q};
  wire signed [SW-1:0] dttl_round_q = dttl_quo_q_q + {{(SW - 1) {1'b0}}, dttl_up_q_q};
  wire signed [SW-1:0] dttl_round_m = dttl_quo_m_q + {{(SW - 1) {1'b0}}, dttl_up_m_q};

  function automatic signed [DW-1:0] dump_limit(input signed [SW-1:0] value);
    begin
      if (value > DUMP_MAX) dump_limit = DUMP_MAX[DW-1:0];
      else if (value < DUMP_MIN) dump_limit = DUMP_MIN[DW-1:0];
      else dump_limit = value[DW-1:0];
    end
  endfunction

  function automatic over_dump(input signed [SW-1:0] value);
    begin
      over_dump = (value > DUMP_MAX) || (value < DUMP_MIN);
    end
  endfunction

  reg signed [DW-1:0] dttl_i_q;
  reg signed [DW-1:0] dttl_q_q;
  reg signed [DW-1:0] dttl_m_q;
  reg dttl_scaled_q;
  reg dttl_dump_sat_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dttl_i_q        <= {DW{1'b0}};
      dttl_q_q        <= {DW{1'b0}};
      dttl_m_q        <= {DW{1'b0}};
      dttl_scaled_q   <= 1'b0;
      dttl_dump_sat_q <= 1'b0;
    end else begin
      dttl_scaled_q   <= dttl_shift_go_q & dttl_en;
      dttl_dump_sat_q <= 1'b0;
      if (dttl_shift_go_q) begin
        dttl_i_q <= dump_limit(dttl_round_i);
        dttl_q_q <= dump_limit(dttl_round_q);
        dttl_m_q <= dump_limit(dttl_round_m);
        dttl_dump_sat_q <= dttl_en & (over_dump(
            dttl_round_i
        ) | over_dump(
            dttl_round_q
        ) | over_dump(
            dttl_round_m
        ));
      end
    end
  end

  // timing error: mid-symbol dump times half the sign change
  reg dttl_sign_prev_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dttl_sign_prev_q <= 1'b0;
    end else if (dttl_scaled_q) begin
      dttl_sign_prev_q <= dttl_i_q[DW-1];
    end
  end

  wire dttl_trans_now = (dttl_i_q[DW-1] != dttl_sign_prev_q);
  wire [DW:0] dttl_m_ext = {dttl_m_q[DW-1], dttl_m_q};
  wire [DW:0] dttl_raw_error = !dttl_trans_now ? {(DW + 1) {1'b0}} :
      dttl_i_q[DW-1] ? -dttl_m_ext : dttl_m_ext;
  wire [DW-1:0] dttl_abs_i = dttl_i_q[DW-1] ? -dttl_i_q : dttl_i_q;
  wire [DW-1:0] dttl_amp_in = (dttl_i_q == DUMP_MIN[DW-1:0]) ? DUMP_MAX[DW-1:0] : dttl_abs_i;

  // Start value of the amplitude: max + min / 4 of the larger of abs(D) and abs(M), and abs(DQ), so
  // that neither the symbol phase nor the subcarrier phase at the start makes it small.
  wire [DW-1:0] dttl_abs_m = dttl_m_q[DW-1] ? -dttl_m_q : dttl_m_q;
  wire [DW-1:0] dttl_abs_q = dttl_q_q[DW-1] ? -dttl_q_q : dttl_q_q;
  wire [DW-1:0] dttl_in_phase = (dttl_abs_i > dttl_abs_m) ? dttl_abs_i : dttl_abs_m;

  // The in-phase part and abs(DQ) are registered in the strobe clock, and the loop takes the larger
  // and the smaller of them in the next one.
  reg [DW-1:0] dttl_in_phase_q;
  reg [DW-1:0] dttl_abs_q_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dttl_in_phase_q <= {DW{1'b0}};
      dttl_abs_q_q    <= {DW{1'b0}};
    end else if (dttl_scaled_q) begin
      dttl_in_phase_q <= dttl_in_phase;
      dttl_abs_q_q    <= dttl_abs_q;
    end
  end

  wire [DW-1:0] dttl_big = (dttl_in_phase_q > dttl_abs_q_q) ? dttl_in_phase_q : dttl_abs_q_q;
  wire [DW-1:0] dttl_small = (dttl_in_phase_q > dttl_abs_q_q) ? dttl_abs_q_q : dttl_in_phase_q;

  // transition flag of the last dump, for the timing lock test
  reg dttl_trans_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dttl_trans_q <= 1'b0;
    end else if (dttl_scaled_q) begin
      dttl_trans_q <= dttl_trans_now;
    end
  end

  // loop
  wire dttl_loop_sat;
  wire [23:0] dttl_err;
  wire dttl_err_live;
  // verilator lint_off UNUSEDSIGNAL
  // the reciprocal and integrator are only observed by the testbench
  wire dttl_update;
  wire [23:0] dttl_recip;
  wire [63:0] dttl_integ;
  // verilator lint_on UNUSEDSIGNAL

  rbx_tcd_loop u_loop (
      .clk                  (clk),
      .rst_n                (rst_n),
      .loop_en              (dttl_en),
      .loop_hold            (dttl_hold),
      .dump_valid           (dttl_scaled_q),
      .dump_amp_update      (1'b1),
      .dump_error           (dttl_raw_error),
      .dump_amp             (dttl_amp_in),
      .dump_start_big       (dttl_big),
      .dump_start_small     (dttl_small),
      .dump_scale           (dttl_i_q),
      .loop_nominal         (dttl_nominal),
      .loop_k1              (dttl_k1),
      .loop_k2              (dttl_k2),
      .loop_aid_en          (1'b0),
      .loop_aid_ratio       (24'd0),
      .cpll_freq            (40'd0),
      .loop_amp_shift       (dttl_amp_shift),
      .loop_amp_floor       (dttl_amp_floor),
      .loop_freq            (dttl_freq_now),
      // verilator lint_off PINCONNECTEMPTY
      .loop_phase_step      (),
      .loop_phase_step_valid(),
      // verilator lint_on PINCONNECTEMPTY
      .loop_update          (dttl_update),
      .loop_amplitude       (dttl_amplitude),
      .loop_error           (dttl_err),
      .loop_error_live      (dttl_err_live),
      .loop_recip           (dttl_recip),
      .loop_integ           (dttl_integ),
      .loop_soft            (soft_bit),
      .loop_soft_valid      (soft_valid),
      .loop_sat             (dttl_loop_sat),
      .loop_mul_blocked     (dttl_mul_blocked),
      .loop_mul_busy        (dttl_mul_busy),
      .loop_mul_claim       (dttl_mul_claim),
      .loop_mul_a           (dttl_mul_a),
      .loop_mul_b           (dttl_mul_b),
      .loop_mul_p           (dttl_mul_p)
  );

  assign sym_start       = dttl_start;
  assign sym_half        = dttl_phase_hi_q[39-PH];
  assign dump_valid      = dttl_scaled_q;
  assign dump_i          = dttl_i_q;
  assign dump_q          = dttl_q_q;
  assign dttl_freq       = dttl_freq_now;
  assign dttl_sat        = dttl_loop_sat | dttl_dump_sat_q;
  assign dttl_error      = dttl_err;
  assign dttl_error_live = dttl_err_live;
  assign dttl_transition = dttl_trans_q;

endmodule
