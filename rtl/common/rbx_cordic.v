// Time-shared vectoring CORDIC: the angle of (x, y)
//
// A vector in the left half-plane is first turned by half a cycle. One shared stage then runs two
// micro-rotations a clock, turning the vector toward the positive x axis by arctan(2^-i) and
// summing the angles, so the ITER rotations take ITER/2 clocks. The last pair is rounded in the
// same clock, and the angle leaves in 2^-PHASE_W cycle, rounded half to even, ITER/2 + 1 clocks
// after the input. Inputs must be at least ITER/2 clocks apart. The arctangents come from a
// generated table.
module rbx_cordic #(
    parameter integer IN_W    = 16,
    parameter integer PHASE_W = 16,
    parameter integer ITER    = 16
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      in_valid,
    input  wire signed [   IN_W-1:0] x,
    input  wire signed [   IN_W-1:0] y,
    output wire                      out_valid,
    output wire        [PHASE_W-1:0] phase
);

  // verilator lint_off UNUSEDPARAM
  // the table length is for readers of the include
  `include "rbx_cordic_atan.vh"
  // verilator lint_on UNUSEDPARAM

  // Ten guard bits below the input LSB keep the angle resolution on small vectors, and three
  // above cover the half-cycle turn and the CORDIC gain of 1.65 on a full-scale diagonal.
  localparam integer GUARD_W = 10;
  localparam integer XY_W = IN_W + 3 + GUARD_W;
  localparam integer ZG_W = 6;
  localparam integer Z_W = PHASE_W + ZG_W;
  localparam integer TABLE_DROP = RBX_CORDIC_ATAN_W - Z_W;
  localparam integer PAIRS = ITER / 2;
  localparam integer PAIR_W = (PAIRS > 1) ? $clog2(PAIRS) : 1;
  localparam [PAIR_W-1:0] PAIR_LAST = PAIRS[PAIR_W-1:0] - 1'b1;
  localparam integer SHIFT_W = $clog2(ITER);
  localparam [Z_W-1:0] HALF_TURN = {1'b1, {(Z_W - 1) {1'b0}}};

  // arctangent of rotation i in 2^-Z_W cycle, rounded from the table
  function [Z_W-1:0] atan_step;
    input integer i;
    reg [RBX_CORDIC_ATAN_W:0] entry;
    begin
      entry = {1'b0, RBX_CORDIC_ATAN[RBX_CORDIC_ATAN_W*i+:RBX_CORDIC_ATAN_W]};
      if (TABLE_DROP > 0) entry = entry + ({{RBX_CORDIC_ATAN_W{1'b0}}, 1'b1} << (TABLE_DROP - 1));
      entry = entry >> TABLE_DROP;
      atan_step = entry[Z_W-1:0];
    end
  endfunction

  // state
  reg signed [XY_W-1:0] cordic_x_q;
  reg signed [XY_W-1:0] cordic_y_q;
  reg [Z_W-1:0] cordic_z_q;
  reg [PAIR_W-1:0] cordic_pair_q;
  reg cordic_busy_q;

  // arctangents of the current pair
  reg [Z_W-1:0] cordic_angle_even;
  reg [Z_W-1:0] cordic_angle_odd;
  integer k;

  always @(*) begin
    cordic_angle_even = {Z_W{1'b0}};
    cordic_angle_odd  = {Z_W{1'b0}};
    for (k = 0; k < PAIRS; k = k + 1) begin
      if (cordic_pair_q == k[PAIR_W-1:0]) begin
        cordic_angle_even = atan_step(2 * k);
        cordic_angle_odd  = atan_step(2 * k + 1);
      end
    end
  end

  // first rotation of the pair, by 2^-2p
  wire [SHIFT_W-1:0] cordic_shift_even = {cordic_pair_q, 1'b0};
  wire [SHIFT_W-1:0] cordic_shift_odd = {cordic_pair_q, 1'b1};
  wire signed [XY_W-1:0] cordic_x_shift0 = cordic_x_q >>> cordic_shift_even;
  wire signed [XY_W-1:0] cordic_y_shift0 = cordic_y_q >>> cordic_shift_even;
  wire cordic_down0 = !cordic_y_q[XY_W-1];
  wire signed [XY_W-1:0] cordic_x_mid = cordic_down0 ? cordic_x_q + cordic_y_shift0 :
      cordic_x_q - cordic_y_shift0;
  wire signed [XY_W-1:0] cordic_y_mid = cordic_down0 ? cordic_y_q - cordic_x_shift0 :
      cordic_y_q + cordic_x_shift0;
  wire [Z_W-1:0] cordic_z_mid = cordic_down0 ? cordic_z_q + cordic_angle_even :
      cordic_z_q - cordic_angle_even;

  // second rotation, by 2^-(2p+1)
  wire signed [XY_W-1:0] cordic_x_shift1 = cordic_x_mid >>> cordic_shift_odd;
  wire signed [XY_W-1:0] cordic_y_shift1 = cordic_y_mid >>> cordic_shift_odd;
  wire cordic_down1 = !cordic_y_mid[XY_W-1];
  wire signed [XY_W-1:0] cordic_x_next = cordic_down1 ? cordic_x_mid + cordic_y_shift1 :
      cordic_x_mid - cordic_y_shift1;
  wire signed [XY_W-1:0] cordic_y_next = cordic_down1 ? cordic_y_mid - cordic_x_shift1 :
      cordic_y_mid + cordic_x_shift1;
  wire [Z_W-1:0] cordic_z_next = cordic_down1 ? cordic_z_mid + cordic_angle_odd :
      cordic_z_mid - cordic_angle_odd;

  // load, turning into the right half-plane, then one pair a clock
  wire signed [XY_W-1:0] cordic_x_in = {{3{x[IN_W-1]}}, x, {GUARD_W{1'b0}}};
  wire signed [XY_W-1:0] cordic_y_in = {{3{y[IN_W-1]}}, y, {GUARD_W{1'b0}}};
  wire cordic_last = cordic_busy_q && (cordic_pair_q == PAIR_LAST);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cordic_x_q <= {XY_W{1'b0}};
      cordic_y_q <= {XY_W{1'b0}};
      cordic_z_q <= {Z_W{1'b0}};
      cordic_pair_q <= {PAIR_W{1'b0}};
      cordic_busy_q <= 1'b0;
    end else if (in_valid) begin
      cordic_x_q <= x[IN_W-1] ? -cordic_x_in : cordic_x_in;
      cordic_y_q <= x[IN_W-1] ? -cordic_y_in : cordic_y_in;
      cordic_z_q <= x[IN_W-1] ? HALF_TURN : {Z_W{1'b0}};
      cordic_pair_q <= {PAIR_W{1'b0}};
      cordic_busy_q <= 1'b1;
    end else if (cordic_busy_q) begin
      cordic_x_q <= cordic_x_next;
      cordic_y_q <= cordic_y_next;
      cordic_z_q <= cordic_z_next;
      cordic_pair_q <= cordic_pair_q + 1'b1;
      if (cordic_last) cordic_busy_q <= 1'b0;
    end
  end

  // output rounding of the last pair, half to even
  wire cordic_round_up = cordic_z_next[ZG_W-1] & ((|cordic_z_next[ZG_W-2:0]) | cordic_z_next[ZG_W]);
  reg [PHASE_W-1:0] cordic_phase_q;
  reg cordic_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cordic_phase_q <= {PHASE_W{1'b0}};
      cordic_valid_q <= 1'b0;
    end else begin
      cordic_valid_q <= cordic_last;
      if (cordic_last) begin
        cordic_phase_q <= cordic_z_next[Z_W-1:ZG_W] + {{(PHASE_W - 1) {1'b0}}, cordic_round_up};
      end
    end
  end

  assign out_valid = cordic_valid_q;
  assign phase = cordic_phase_q;

endmodule
