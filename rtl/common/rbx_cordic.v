// Pipelined vectoring CORDIC: the angle of (x, y)
//
// A vector in the left half-plane is first turned by half a cycle. Each of ITER stages then turns
// it toward the positive x axis by arctan(2^-i) with a fixed shift and sums the angles, one
// rotation a clock, so a new vector can enter in every clock. The angle leaves in 2^-PHASE_W
// cycle, rounded half to even, ITER + 2 clocks after the input. The arctangents come from a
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

  // Stage registers: stage i holds the vector before rotation i. The last rotation needs only the
  // sign of y, so x stops one stage short.
  reg signed [XY_W-1:0] cordic_x_q[0:ITER-2];
  reg signed [XY_W-1:0] cordic_y_q[0:ITER-1];
  reg [Z_W-1:0] cordic_z_q[0:ITER-1];
  reg [ITER-1:0] cordic_live_q;

  // input, turned into the right half-plane
  wire signed [XY_W-1:0] cordic_x_in = {{3{x[IN_W-1]}}, x, {GUARD_W{1'b0}}};
  wire signed [XY_W-1:0] cordic_y_in = {{3{y[IN_W-1]}}, y, {GUARD_W{1'b0}}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cordic_x_q[0] <= {XY_W{1'b0}};
      cordic_y_q[0] <= {XY_W{1'b0}};
      cordic_z_q[0] <= {Z_W{1'b0}};
      cordic_live_q[0] <= 1'b0;
    end else begin
      cordic_live_q[0] <= in_valid;
      if (in_valid) begin
        cordic_x_q[0] <= x[IN_W-1] ? -cordic_x_in : cordic_x_in;
        cordic_y_q[0] <= x[IN_W-1] ? -cordic_y_in : cordic_y_in;
        cordic_z_q[0] <= x[IN_W-1] ? HALF_TURN : {Z_W{1'b0}};
      end
    end
  end

  // one micro-rotation between each pair of stages
  reg [Z_W-1:0] cordic_z_done_q;
  reg cordic_done_q;

  genvar r;
  generate
    for (r = 0; r < ITER; r = r + 1) begin : g_rot
      wire [Z_W-1:0] cordic_angle = atan_step(r);
      wire cordic_down = !cordic_y_q[r][XY_W-1];
      wire [Z_W-1:0] cordic_z_rot = cordic_down ? cordic_z_q[r] + cordic_angle :
          cordic_z_q[r] - cordic_angle;

      if (r < ITER - 1) begin : g_next
        wire signed [XY_W-1:0] cordic_x_shift = cordic_x_q[r] >>> r;
        wire signed [XY_W-1:0] cordic_y_rot = cordic_down ? cordic_y_q[r] - cordic_x_shift :
            cordic_y_q[r] + cordic_x_shift;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            cordic_y_q[r+1] <= {XY_W{1'b0}};
            cordic_z_q[r+1] <= {Z_W{1'b0}};
            cordic_live_q[r+1] <= 1'b0;
          end else begin
            cordic_live_q[r+1] <= cordic_live_q[r];
            if (cordic_live_q[r]) begin
              cordic_y_q[r+1] <= cordic_y_rot;
              cordic_z_q[r+1] <= cordic_z_rot;
            end
          end
        end
      end else begin : g_last
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            cordic_z_done_q <= {Z_W{1'b0}};
            cordic_done_q   <= 1'b0;
          end else begin
            cordic_done_q <= cordic_live_q[r];
            if (cordic_live_q[r]) cordic_z_done_q <= cordic_z_rot;
          end
        end
      end

      if (r < ITER - 2) begin : g_next_x
        wire signed [XY_W-1:0] cordic_y_shift = cordic_y_q[r] >>> r;
        wire signed [XY_W-1:0] cordic_x_rot = cordic_down ? cordic_x_q[r] + cordic_y_shift :
            cordic_x_q[r] - cordic_y_shift;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            cordic_x_q[r+1] <= {XY_W{1'b0}};
          end else if (cordic_live_q[r]) begin
            cordic_x_q[r+1] <= cordic_x_rot;
          end
        end
      end
    end
  endgenerate

  // rounding half to even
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
