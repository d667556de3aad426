// Pipelined vectoring CORDIC: the angle of (x, y)
//
// A vector in the left half-plane is first turned by half a cycle, then each of ITER stages turns
// it toward the positive x axis by arctan(2^-i) and sums the angles. The angle leaves in 2^-PHASE_W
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

  // arctangent of stage i in 2^-Z_W cycle, rounded from the table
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

  // stage 0: into the right half-plane
  wire signed [XY_W-1:0] cordic_x_in = {{3{x[IN_W-1]}}, x, {GUARD_W{1'b0}}};
  wire signed [XY_W-1:0] cordic_y_in = {{3{y[IN_W-1]}}, y, {GUARD_W{1'b0}}};

  reg signed [XY_W-1:0] cordic_x_q[0:ITER];
  reg signed [XY_W-1:0] cordic_y_q[0:ITER];
  reg [Z_W-1:0] cordic_z_q[0:ITER];
  reg [ITER+1:0] cordic_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cordic_x_q[0] <= {XY_W{1'b0}};
      cordic_y_q[0] <= {XY_W{1'b0}};
      cordic_z_q[0] <= {Z_W{1'b0}};
    end else if (x[IN_W-1]) begin
      cordic_x_q[0] <= -cordic_x_in;
      cordic_y_q[0] <= -cordic_y_in;
      cordic_z_q[0] <= HALF_TURN;
    end else begin
      cordic_x_q[0] <= cordic_x_in;
      cordic_y_q[0] <= cordic_y_in;
      cordic_z_q[0] <= {Z_W{1'b0}};
    end
  end

  // micro-rotations
  genvar s;
  generate
    for (s = 0; s < ITER; s = s + 1) begin : g_stage
      localparam [Z_W-1:0] ANGLE = atan_step(s);
      wire signed [XY_W-1:0] cordic_x_shift = cordic_x_q[s] >>> s;
      wire signed [XY_W-1:0] cordic_y_shift = cordic_y_q[s] >>> s;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cordic_x_q[s+1] <= {XY_W{1'b0}};
          cordic_y_q[s+1] <= {XY_W{1'b0}};
          cordic_z_q[s+1] <= {Z_W{1'b0}};
        end else if (cordic_y_q[s][XY_W-1]) begin
          cordic_x_q[s+1] <= cordic_x_q[s] - cordic_y_shift;
          cordic_y_q[s+1] <= cordic_y_q[s] + cordic_x_shift;
          cordic_z_q[s+1] <= cordic_z_q[s] - ANGLE;
        end else begin
          cordic_x_q[s+1] <= cordic_x_q[s] + cordic_y_shift;
          cordic_y_q[s+1] <= cordic_y_q[s] - cordic_x_shift;
          cordic_z_q[s+1] <= cordic_z_q[s] + ANGLE;
        end
      end
    end
  endgenerate

  // output rounding, half to even
  wire [Z_W-1:0] cordic_z_last = cordic_z_q[ITER];
  wire cordic_round_up = cordic_z_last[ZG_W-1] & ((|cordic_z_last[ZG_W-2:0]) | cordic_z_last[ZG_W]);
  reg [PHASE_W-1:0] cordic_phase_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cordic_phase_q <= {PHASE_W{1'b0}};
    end else begin
      cordic_phase_q <= cordic_z_last[Z_W-1:ZG_W] + {{(PHASE_W - 1) {1'b0}}, cordic_round_up};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cordic_valid_q <= {(ITER + 2) {1'b0}};
    end else begin
      cordic_valid_q <= {cordic_valid_q[ITER:0], in_valid};
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // the last stage leaves only its angle, its x and y are not needed
  wire cordic_unused = &{1'b0, cordic_x_q[ITER], cordic_y_q[ITER]};
  // verilator lint_on UNUSEDSIGNAL

  assign out_valid = cordic_valid_q[ITER+1];
  assign phase = cordic_phase_q;

endmodule
