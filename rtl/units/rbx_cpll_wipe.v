// Carrier wipe-off and integrate-and-dump
//
// Each AGC sample is rotated by the conjugate NCO phasor, sampled on the strobe, using one shared
// multiplier over four clocks (I cos, Q sin, Q cos, I sin). The 8 Msps result leaves on wo_* and is
// summed over 2^d samples. Every dump is scaled by 2^(8-d), so its gain does not depend on d. The sum
// is held for one clock and scaled in the next, so a dump leaves two clocks after its boundary. The
// dump length is registered, which is safe because d changes only on a boundary clock and the next
// sample comes several clocks later.
module rbx_cpll_wipe (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        wipe_enable,
    input  wire [ 3:0] wipe_dump_log2,
    // verilator lint_off UNUSEDSIGNAL
    // only the top 20 phase bits address the sin/cos table
    input  wire [39:0] cpll_phase,
    // verilator lint_on UNUSEDSIGNAL
    input  wire        agc_valid,
    input  wire [15:0] agc_i,
    input  wire [15:0] agc_q,
    output wire        wo_valid,
    output wire [15:0] wo_i,
    output wire [15:0] wo_q,
    output wire        dump_boundary,
    output wire        dump_valid,
    output wire [23:0] dump_i,
    output wire [23:0] dump_q,
    output wire [ 3:0] dump_log2,
    input  wire [19:0] trig_alt_phase,
    output wire [15:0] trig_sin,
    output wire [15:0] trig_cos
);

  // verilator lint_off UNUSEDPARAM
  // shared include, this module uses only some of its fields
  `include "rbx_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer MUL_STAGES = 3;
  localparam integer PROD_W = 2 * RBX_IQ_W;
  localparam integer SUM_W = PROD_W + 1;
  localparam integer TRIG_SHIFT = RBX_TRIG_W - 1;
  localparam integer ACC_W = RBX_IQ_W + 13;
  localparam integer SCALED_W = ACC_W + 5;
  localparam integer DUMP_W = 24;
  localparam integer COUNT_W = 13;
  localparam signed [RBX_IQ_W-1:0] IQ_MAX = {1'b0, {(RBX_IQ_W - 1) {1'b1}}};
  localparam signed [RBX_IQ_W-1:0] IQ_MIN = {1'b1, {(RBX_IQ_W - 1) {1'b0}}};

  // sample and phase on the strobe
  reg signed [RBX_IQ_W-1:0] wipe_i_s0;
  reg signed [RBX_IQ_W-1:0] wipe_q_s0;
  reg [RBX_TRIG_PHASE_W-1:0] wipe_phase_s0;
  reg [RBX_SINCOS_LAT:0] wipe_valid_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wipe_i_s0       <= {RBX_IQ_W{1'b0}};
      wipe_q_s0       <= {RBX_IQ_W{1'b0}};
      wipe_phase_s0   <= {RBX_TRIG_PHASE_W{1'b0}};
      wipe_valid_pipe <= {(RBX_SINCOS_LAT + 1) {1'b0}};
    end else begin
      wipe_valid_pipe <= {wipe_valid_pipe[RBX_SINCOS_LAT-1:0], agc_valid};
      if (agc_valid) begin
        wipe_i_s0     <= agc_i;
        wipe_q_s0     <= agc_q;
        // the table adds half an LSB, so truncating the phase here is unbiased
        wipe_phase_s0 <= cpll_phase[RBX_NCO_W-1:RBX_NCO_W-RBX_TRIG_PHASE_W];
      end
    end
  end

  wire signed [RBX_TRIG_W-1:0] wipe_sin;
  wire signed [RBX_TRIG_W-1:0] wipe_cos;

  // the table is ours in the clock after the strobe and lent out in the other seven
  wire [RBX_TRIG_PHASE_W-1:0] wipe_trig_phase = wipe_valid_pipe[0] ? wipe_phase_s0 : trig_alt_phase;

  assign trig_sin = wipe_sin;
  assign trig_cos = wipe_cos;

  rbx_sincos #(
      .PHASE_W(RBX_TRIG_PHASE_W),
      .OUT_W  (RBX_TRIG_W)
  ) u_sincos (
      .clk  (clk),
      .rst_n(rst_n),
      .phase(wipe_trig_phase),
      .sin  (wipe_sin),
      .cos  (wipe_cos)
  );

  // four products on one multiplier; the sample is copied because the next strobe lands in slot 2
  reg signed [RBX_IQ_W-1:0] wipe_i_s1;
  reg signed [RBX_IQ_W-1:0] wipe_q_s1;
  reg signed [RBX_TRIG_W-1:0] wipe_sin_q;
  reg signed [RBX_TRIG_W-1:0] wipe_cos_q;
  reg [1:0] wipe_slot_q;
  reg wipe_busy_q;
  wire wipe_trig_valid = wipe_valid_pipe[RBX_SINCOS_LAT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wipe_i_s1   <= {RBX_IQ_W{1'b0}};
      wipe_q_s1   <= {RBX_IQ_W{1'b0}};
      wipe_sin_q  <= {RBX_TRIG_W{1'b0}};
      wipe_cos_q  <= {RBX_TRIG_W{1'b0}};
      wipe_slot_q <= 2'd0;
      wipe_busy_q <= 1'b0;
    end else if (wipe_trig_valid) begin
      wipe_i_s1   <= wipe_i_s0;
      wipe_q_s1   <= wipe_q_s0;
      wipe_sin_q  <= wipe_sin;
      wipe_cos_q  <= wipe_cos;
      wipe_slot_q <= 2'd0;
      wipe_busy_q <= 1'b1;
    end else if (wipe_busy_q) begin
      wipe_slot_q <= wipe_slot_q + 2'd1;
      if (wipe_slot_q == 2'd3) begin
        wipe_busy_q <= 1'b0;
      end
    end
  end

  reg signed [  RBX_IQ_W-1:0] wipe_mul_a;
  reg signed [RBX_TRIG_W-1:0] wipe_mul_b;

  always @(*) begin
    case (wipe_slot_q)
      2'd0: begin
        wipe_mul_a = wipe_i_s1;
        wipe_mul_b = wipe_cos_q;
      end
      2'd1: begin
        wipe_mul_a = wipe_q_s1;
        wipe_mul_b = wipe_sin_q;
      end
      2'd2: begin
        wipe_mul_a = wipe_q_s1;
        wipe_mul_b = wipe_cos_q;
      end
      default: begin
        wipe_mul_a = wipe_i_s1;
        wipe_mul_b = wipe_sin_q;
      end
    endcase
  end

  wire wipe_prod_valid;
  wire signed [PROD_W-1:0] wipe_prod;

  rbx_mul #(
      .A_W   (RBX_IQ_W),
      .B_W   (RBX_TRIG_W),
      .STAGES(MUL_STAGES)
  ) u_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wipe_busy_q),
      .a        (wipe_mul_a),
      .b        (wipe_mul_b),
      .out_valid(wipe_prod_valid),
      .p        (wipe_prod)
  );

  // pair sums: I' = I cos + Q sin, Q' = Q cos - I sin
  reg [1:0] wipe_out_slot_q;
  reg signed [PROD_W-1:0] wipe_first_q;
  wire signed [SUM_W-1:0] wipe_first_ext = {wipe_first_q[PROD_W-1], wipe_first_q};
  wire signed [SUM_W-1:0] wipe_prod_ext = {wipe_prod[PROD_W-1], wipe_prod};
  wire signed [SUM_W-1:0] wipe_pair = wipe_out_slot_q[1] ? (wipe_first_ext - wipe_prod_ext) :
      (wipe_first_ext + wipe_prod_ext);

  // round half to even, then saturate
  // verilator lint_off UNUSEDSIGNAL
  // the low bits are dropped by the rounding
  wire signed [SUM_W-1:0] wipe_pair_round = wipe_pair +
      {{(SUM_W - TRIG_SHIFT) {1'b0}}, 1'b0, {(TRIG_SHIFT - 1) {1'b1}}} +
      {{(SUM_W - 1) {1'b0}}, wipe_pair[TRIG_SHIFT]};
  // verilator lint_on UNUSEDSIGNAL
  wire signed [SUM_W-TRIG_SHIFT-1:0] wipe_pair_shift = wipe_pair_round[SUM_W-1:TRIG_SHIFT];
  wire wipe_pair_hi = (wipe_pair_shift > $signed(
      {{(SUM_W - TRIG_SHIFT - RBX_IQ_W) {1'b0}}, IQ_MAX}
  ));
  wire wipe_pair_lo = (wipe_pair_shift < $signed(
      {{(SUM_W - TRIG_SHIFT - RBX_IQ_W) {1'b1}}, IQ_MIN}
  ));
  wire [RBX_IQ_W-1:0] wipe_pair_sat = wipe_pair_hi ? IQ_MAX : wipe_pair_lo ? IQ_MIN :
      wipe_pair_shift[RBX_IQ_W-1:0];

  reg signed [RBX_IQ_W-1:0] wo_i_q;
  reg signed [RBX_IQ_W-1:0] wo_q_q;
  reg wo_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wipe_out_slot_q <= 2'd0;
      wipe_first_q    <= {PROD_W{1'b0}};
      wo_i_q          <= {RBX_IQ_W{1'b0}};
      wo_q_q          <= {RBX_IQ_W{1'b0}};
      wo_valid_q      <= 1'b0;
    end else begin
      wo_valid_q <= 1'b0;
      if (wipe_prod_valid) begin
        wipe_out_slot_q <= wipe_out_slot_q + 2'd1;
        if (!wipe_out_slot_q[0]) begin
          wipe_first_q <= wipe_prod;
        end else if (!wipe_out_slot_q[1]) begin
          wo_i_q <= wipe_enable ? wipe_pair_sat : {RBX_IQ_W{1'b0}};
        end else begin
          wo_q_q     <= wipe_enable ? wipe_pair_sat : {RBX_IQ_W{1'b0}};
          wo_valid_q <= 1'b1;
        end
      end
    end
  end

  assign wo_valid = wo_valid_q;
  assign wo_i = wo_i_q;
  assign wo_q = wo_q_q;

  // integrate and dump
  reg signed [ACC_W-1:0] dump_acc_i_q;
  reg signed [ACC_W-1:0] dump_acc_q_q;
  reg [COUNT_W-1:0] dump_count_q;
  reg signed [DUMP_W-1:0] dump_i_q;
  reg signed [DUMP_W-1:0] dump_q_q;
  reg dump_valid_q;
  reg dump_end_q;
  reg [3:0] dump_log2_q;

  wire [3:0] dump_d = (wipe_dump_log2 < 4'd3) ? 4'd3 : (wipe_dump_log2 > 4'd13) ? 4'd13 :
      wipe_dump_log2;

  // dump length, one clock behind the sequencer
  reg [3:0] dump_d_q;
  reg [3:0] dump_shift_q;
  reg [COUNT_W-1:0] dump_last_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dump_d_q     <= 4'd3;
      dump_shift_q <= 4'd0;
      dump_last_q  <= {{(COUNT_W - 3) {1'b0}}, 3'b111};
    end else begin
      dump_d_q     <= dump_d;
      dump_shift_q <= dump_d - 4'd3;
      dump_last_q  <= ({{(COUNT_W - 1) {1'b0}}, 1'b1} << dump_d) - 1'b1;
    end
  end

  wire dump_end = wo_valid_q & (dump_count_q >= dump_last_q);
  wire signed [ACC_W-1:0] dump_sum_i = dump_acc_i_q + {{(ACC_W - RBX_IQ_W) {wo_i_q[RBX_IQ_W-1]}}, wo_i_q};
  wire signed [ACC_W-1:0] dump_sum_q = dump_acc_q_q + {{(ACC_W - RBX_IQ_W) {wo_q_q[RBX_IQ_W-1]}}, wo_q_q};

  // scale by 2^(8-d): left by 5, then right by d-3 with rounding half to even
  function [DUMP_W-1:0] dump_scale;
    input signed [ACC_W-1:0] sum;
    input [3:0] shift;
    reg signed [SCALED_W-1:0] wide;
    reg signed [SCALED_W-1:0] half;
    // verilator lint_off UNUSEDSIGNAL
    // the top bits are sign copies of a value that fits the dump width
    reg signed [SCALED_W-1:0] rounded;
    // verilator lint_on UNUSEDSIGNAL
    begin
      wide = {sum, 5'b0};
      if (shift == 4'd0) begin
        rounded = wide;
      end else begin
        half = ({{(SCALED_W - 1) {1'b0}}, 1'b1} << (shift - 1)) - 1;
        rounded = (wide + half + $signed({{(SCALED_W - 1) {1'b0}}, wide[{2'b00, shift}]})) >>>
            shift;
      end
      dump_scale = rounded[DUMP_W-1:0];
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dump_acc_i_q <= {ACC_W{1'b0}};
      dump_acc_q_q <= {ACC_W{1'b0}};
      dump_count_q <= {COUNT_W{1'b0}};
      dump_i_q     <= {DUMP_W{1'b0}};
      dump_q_q     <= {DUMP_W{1'b0}};
      dump_valid_q <= 1'b0;
      dump_end_q   <= 1'b0;
      dump_log2_q  <= 4'd3;
    end else begin
      dump_end_q   <= dump_end & wipe_enable;
      dump_valid_q <= dump_end_q;
      // dump_shift_q and dump_d_q still hold the length of the dump that has ended
      if (dump_end_q) begin
        dump_i_q    <= dump_scale(dump_acc_i_q, dump_shift_q);
        dump_q_q    <= dump_scale(dump_acc_q_q, dump_shift_q);
        dump_log2_q <= dump_d_q;
      end
      if (!wipe_enable) begin
        dump_acc_i_q <= {ACC_W{1'b0}};
        dump_acc_q_q <= {ACC_W{1'b0}};
        dump_count_q <= {COUNT_W{1'b0}};
      end else if (dump_end) begin
        // the sum of the dump is held for one clock and scaled from there
        dump_acc_i_q <= dump_sum_i;
        dump_acc_q_q <= dump_sum_q;
        dump_count_q <= {COUNT_W{1'b0}};
      end else if (dump_end_q) begin
        dump_acc_i_q <= wo_valid_q ? {{(ACC_W - RBX_IQ_W) {wo_i_q[RBX_IQ_W-1]}}, wo_i_q} : {ACC_W{1'b0}};
        dump_acc_q_q <= wo_valid_q ? {{(ACC_W - RBX_IQ_W) {wo_q_q[RBX_IQ_W-1]}}, wo_q_q} : {ACC_W{1'b0}};
        dump_count_q <= {{(COUNT_W - 1) {1'b0}}, wo_valid_q};
      end else if (wo_valid_q) begin
        dump_acc_i_q <= dump_sum_i;
        dump_acc_q_q <= dump_sum_q;
        dump_count_q <= dump_count_q + 1'b1;
      end
    end
  end

  assign dump_boundary = dump_end & wipe_enable;
  assign dump_valid = dump_valid_q;
  assign dump_i = dump_i_q;
  assign dump_q = dump_q_q;
  assign dump_log2 = dump_log2_q;

endmodule
