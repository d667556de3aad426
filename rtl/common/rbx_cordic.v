// Time-shared vectoring CORDIC: the angle of (x, y)
//
// A vector in the left half-plane is first turned by half a cycle. Two registers then pass each
// vector back and forth through one micro-rotation each way, turning it toward the positive x
// axis by arctan(2^-i) and summing the angles, one rotation a clock. Two vectors can be in the
// ring at once, so a new vector every ITER/2 clocks is taken, and the angle leaves in
// 2^-PHASE_W cycle, rounded half to even, ITER + 2 clocks after the input, as from a fully
// unrolled CORDIC. The arctangents come from a generated table.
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
  localparam integer STEP_W = $clog2(ITER);
  localparam [STEP_W-1:0] STEP_LAST = ITER[STEP_W-1:0] - 1'b1;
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

  // ring registers, each with the number of the rotation its vector takes next
  reg signed [XY_W-1:0] cordic_x_q[0:1];
  reg signed [XY_W-1:0] cordic_y_q[0:1];
  reg [Z_W-1:0] cordic_z_q[0:1];
  reg [STEP_W-1:0] cordic_step_q[0:1];
  reg [1:0] cordic_live_q;

  // one micro-rotation on the way out of each register
  wire signed [XY_W-1:0] cordic_x_rot[0:1];
  wire signed [XY_W-1:0] cordic_y_rot[0:1];
  wire [Z_W-1:0] cordic_z_rot[0:1];
  wire [1:0] cordic_last;

  genvar r;
  generate
    for (r = 0; r < 2; r = r + 1) begin : g_rot
      reg [Z_W-1:0] cordic_angle;
      integer k;

      always @(*) begin
        cordic_angle = {Z_W{1'b0}};
        for (k = 0; k < ITER; k = k + 1) begin
          if (cordic_step_q[r] == k[STEP_W-1:0]) cordic_angle = atan_step(k);
        end
      end

      wire signed [XY_W-1:0] cordic_x_shift = cordic_x_q[r] >>> cordic_step_q[r];
      wire signed [XY_W-1:0] cordic_y_shift = cordic_y_q[r] >>> cordic_step_q[r];
      wire cordic_down = !cordic_y_q[r][XY_W-1];

      assign cordic_x_rot[r] = cordic_down ? cordic_x_q[r] + cordic_y_shift :
          cordic_x_q[r] - cordic_y_shift;
      assign cordic_y_rot[r] = cordic_down ? cordic_y_q[r] - cordic_x_shift :
          cordic_y_q[r] + cordic_x_shift;
      assign cordic_z_rot[r] = cordic_down ? cordic_z_q[r] + cordic_angle :
          cordic_z_q[r] - cordic_angle;
      assign cordic_last[r] = cordic_live_q[r] && (cordic_step_q[r] == STEP_LAST);
    end
  endgenerate

  // A new vector goes into the register whose feed from the other one is empty or finishing, so
  // it never meets the vector already in the ring. A vector that finds no room is dropped.
  wire signed [XY_W-1:0] cordic_x_in = {{3{x[IN_W-1]}}, x, {GUARD_W{1'b0}}};
  wire signed [XY_W-1:0] cordic_y_in = {{3{y[IN_W-1]}}, y, {GUARD_W{1'b0}}};
  wire [1:0] cordic_feed_free = ~cordic_live_q | cordic_last;
  wire cordic_load_0 = in_valid && cordic_feed_free[1];
  wire cordic_load_1 = in_valid && !cordic_feed_free[1] && cordic_feed_free[0];

  generate
    for (r = 0; r < 2; r = r + 1) begin : g_ring
      wire cordic_load = (r == 0) ? cordic_load_0 : cordic_load_1;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cordic_x_q[r] <= {XY_W{1'b0}};
          cordic_y_q[r] <= {XY_W{1'b0}};
          cordic_z_q[r] <= {Z_W{1'b0}};
          cordic_step_q[r] <= {STEP_W{1'b0}};
          cordic_live_q[r] <= 1'b0;
        end else if (cordic_load) begin
          cordic_x_q[r] <= x[IN_W-1] ? -cordic_x_in : cordic_x_in;
          cordic_y_q[r] <= x[IN_W-1] ? -cordic_y_in : cordic_y_in;
          cordic_z_q[r] <= x[IN_W-1] ? HALF_TURN : {Z_W{1'b0}};
          cordic_step_q[r] <= {STEP_W{1'b0}};
          cordic_live_q[r] <= 1'b1;
        end else begin
          cordic_x_q[r] <= cordic_x_rot[1-r];
          cordic_y_q[r] <= cordic_y_rot[1-r];
          cordic_z_q[r] <= cordic_z_rot[1-r];
          cordic_step_q[r] <= cordic_step_q[1-r] + 1'b1;
          cordic_live_q[r] <= cordic_live_q[1-r] && !cordic_last[1-r];
        end
      end
    end
  endgenerate

  // finished angle, then rounding half to even
  reg [Z_W-1:0] cordic_z_done_q;
  reg cordic_done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cordic_z_done_q <= {Z_W{1'b0}};
      cordic_done_q   <= 1'b0;
    end else begin
      cordic_done_q <= |cordic_last;
      if (cordic_last[0]) cordic_z_done_q <= cordic_z_rot[0];
      else if (cordic_last[1]) cordic_z_done_q <= cordic_z_rot[1];
    end
  end

  wire cordic_round_up = cordic_z_done_q[ZG_W-1] &
      ((|cordic_z_done_q[ZG_W-2:0]) | cordic_z_done_q[ZG_W]);
  reg [PHASE_W-1:0] cordic_phase_q;
  reg cordic_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cordic_phase_q <= {PHASE_W{1'b0}};
      cordic_valid_q <= 1'b0;
    end else begin
      cordic_valid_q <= cordic_done_q;
      if (cordic_done_q) begin
        cordic_phase_q <= cordic_z_done_q[Z_W-1:ZG_W] + {{(PHASE_W - 1) {1'b0}}, cordic_round_up};
      end
    end
  end

  assign out_valid = cordic_valid_q;
  assign phase = cordic_phase_q;

endmodule
