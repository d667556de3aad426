// Subcarrier NCO and the I and Q arms of the telecommand demodulator
//
// The 40-bit subcarrier NCO advances on every clock. At each 1 Msps sample its phase is looked up in the
// shared sin/cos unit, and one pipelined multiplier forms the I arm (sample times sine) and then the Q arm
// (sample times cosine) on consecutive clocks. Both products are rounded half to even to 17 bits.
module rbx_tcd_mix (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        mix_en,
    input  wire [39:0] mix_freq,
    input  wire [39:0] mix_step,
    input  wire        mix_step_valid,
    input  wire        cic_valid,
    input  wire [15:0] cic_data,
    output wire        arm_valid,
    output wire [16:0] arm_i,
    output wire [16:0] arm_q,
    output wire [39:0] mix_phase
);

  // verilator lint_off UNUSEDPARAM
  // the include files define more names than this module uses
  `include "rbx_defs.vh"
  `include "rbx_tcd_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer AW = RBX_TCD_ARM_W;
  localparam integer LAT = RBX_SINCOS_LAT;

  // Subcarrier NCO. The phase is summed in two halves with the carry registered between them, so the
  // upper half, which addresses the sine table, is one clock behind the lower half. A phase step
  // from the loop is added with the word of the next clock, in the same two halves.
  localparam integer PH = 20;
  reg [PH-1:0] mix_phase_lo_q;
  reg [39-PH:0] mix_phase_hi_q;
  reg [39-PH:0] mix_freq_hi_q;
  reg [39-PH:0] mix_step_hi_q;
  reg [1:0] mix_phase_carry_q;
  reg [39:0] mix_step_q;
  reg mix_apply_q;
  wire [39:0] mix_step_now = mix_apply_q ? mix_step_q : 40'd0;
  wire [PH+1:0] mix_phase_lo = {2'b00, mix_phase_lo_q} + {2'b00, mix_freq[PH-1:0]} +
      {2'b00, mix_step_now[PH-1:0]};
  wire [39-PH:0] mix_phase_hi = mix_phase_hi_q + mix_freq_hi_q + mix_step_hi_q +
      {{(38 - PH) {1'b0}}, mix_phase_carry_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mix_phase_lo_q    <= {PH{1'b0}};
      mix_phase_hi_q    <= {(40 - PH) {1'b0}};
      mix_freq_hi_q     <= {(40 - PH) {1'b0}};
      mix_step_hi_q     <= {(40 - PH) {1'b0}};
      mix_phase_carry_q <= 2'b00;
      mix_step_q        <= 40'd0;
      mix_apply_q       <= 1'b0;
    end else if (!mix_en) begin
      mix_phase_lo_q    <= {PH{1'b0}};
      mix_phase_hi_q    <= {(40 - PH) {1'b0}};
      mix_freq_hi_q     <= {(40 - PH) {1'b0}};
      mix_step_hi_q     <= {(40 - PH) {1'b0}};
      mix_phase_carry_q <= 2'b00;
      mix_step_q        <= 40'd0;
      mix_apply_q       <= 1'b0;
    end else begin
      mix_apply_q       <= mix_step_valid;
      mix_phase_lo_q    <= mix_phase_lo[PH-1:0];
      mix_phase_carry_q <= mix_phase_lo[PH+1:PH];
      mix_freq_hi_q     <= mix_freq[39:PH];
      mix_step_hi_q     <= mix_step_now[39:PH];
      mix_phase_hi_q    <= mix_phase_hi;
      if (mix_step_valid) mix_step_q <= mix_step;
    end
  end

  // sine and cosine at the sample
  wire signed [15:0] mix_sin;
  wire signed [15:0] mix_cos;

  rbx_sincos #(
      .PHASE_W(20),
      .OUT_W  (16)
  ) u_sincos (
      .clk  (clk),
      .rst_n(rst_n),
      .phase(mix_phase_hi_q),
      .sin  (mix_sin),
      .cos  (mix_cos)
  );

  // sample delayed to meet its sine and cosine
  reg [LAT:0] mix_valid_q;
  reg [15:0] mix_data_q[0:LAT];
  integer k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mix_valid_q <= {(LAT + 1) {1'b0}};
      for (k = 0; k <= LAT; k = k + 1) mix_data_q[k] <= 16'd0;
    end else begin
      mix_valid_q   <= {mix_valid_q[LAT-1:0], cic_valid & mix_en};
      mix_data_q[0] <= cic_data;
      for (k = 1; k <= LAT; k = k + 1) mix_data_q[k] <= mix_data_q[k-1];
    end
  end

  // Two products on one multiplier, sine in the clock of the sample and cosine in the next. The
  // sample waits one clock more than the table, because the upper phase half is a clock late.
  wire mix_first = mix_valid_q[LAT];
  reg mix_second_q;
  reg signed [15:0] mix_cos_q;
  reg signed [15:0] mix_hold_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mix_second_q <= 1'b0;
      mix_cos_q    <= 16'sd0;
      mix_hold_q   <= 16'sd0;
    end else begin
      mix_second_q <= mix_first;
      if (mix_first) begin
        mix_cos_q  <= mix_cos;
        mix_hold_q <= mix_data_q[LAT];
      end
    end
  end

  wire signed [15:0] mix_mul_a = mix_first ? mix_data_q[LAT] : mix_hold_q;
  wire signed [15:0] mix_mul_b = mix_first ? mix_sin : mix_cos_q;
  wire signed [31:0] mix_mul_p;
  wire mix_mul_valid;

  rbx_mul #(
      .A_W(16),
      .B_W(16),
      .STAGES(3)
  ) u_mul (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(mix_first | mix_second_q),
      .a(mix_mul_a),
      .b(mix_mul_b),
      .out_valid(mix_mul_valid),
      .p(mix_mul_p)
  );

  // round to 17 bits, 2^-15 of the product
  function automatic signed [AW-1:0] arm_round(input signed [31:0] value);
    reg signed [AW-1:0] quo;
    reg [14:0] rem;
    begin
      quo = value[31:15];
      rem = value[14:0];
      if (rem > 15'h4000 || (rem == 15'h4000 && quo[0])) quo = quo + 1'b1;
      arm_round = quo;
    end
  endfunction

  reg mix_phase_sel_q;
  reg signed [AW-1:0] mix_i_q;
  reg signed [AW-1:0] mix_q_q;
  reg mix_out_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mix_phase_sel_q <= 1'b0;
      mix_i_q         <= {AW{1'b0}};
      mix_q_q         <= {AW{1'b0}};
      mix_out_valid_q <= 1'b0;
    end else begin
      mix_out_valid_q <= 1'b0;
      if (mix_mul_valid) begin
        mix_phase_sel_q <= ~mix_phase_sel_q;
        if (!mix_phase_sel_q) begin
          mix_i_q <= arm_round(mix_mul_p);
        end else begin
          mix_q_q         <= arm_round(mix_mul_p);
          mix_out_valid_q <= 1'b1;
        end
      end
    end
  end

  assign arm_valid = mix_out_valid_q;
  assign arm_i     = mix_i_q;
  assign arm_q     = mix_q_q;
  assign mix_phase = {mix_phase_hi_q, {PH{1'b0}}};

endmodule
