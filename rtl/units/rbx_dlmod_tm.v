// Telemetry source for the downlink modulator
//
// A 32-bit bit NCO drives tm_clk (high in the second half of each bit). The synchronized tm_data is sampled
// where tm_clk rises and applied at the next bit boundary, where the NCO wraps. The output is the bit as
// +-32767 (NRZ) or the bit times a sine subcarrier from its own NCO. Both NCOs sit at zero while off.
module rbx_dlmod_tm (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               tm_on,
    input  wire               tm_subcarrier,
    input  wire        [31:0] tm_bit_freq,
    input  wire        [31:0] tm_sc_freq,
    input  wire               tm_data_sync,
    output wire               tm_clk,
    output wire               tm_bit,
    output wire               tm_boundary,
    output wire signed [15:0] tm_signal
);

  // verilator lint_off UNUSEDPARAM
  // the include file defines more names than this module uses
  `include "rbx_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam signed [15:0] TM_ONE = 16'sd32767;

  // bit NCO
  reg  [31:0] tm_bit_acc_q;
  wire [32:0] tm_bit_sum = {1'b0, tm_bit_acc_q} + {1'b0, tm_bit_freq};
  wire        tm_wrap = tm_on & tm_bit_sum[32];
  wire        tm_mid = tm_on & ~tm_bit_acc_q[31] & tm_bit_sum[31];

  // sample at mid-bit, apply at the boundary
  reg         tm_sample_q;
  reg         tm_bit_q;
  reg         tm_boundary_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tm_bit_acc_q  <= 32'd0;
      tm_sample_q   <= 1'b0;
      tm_bit_q      <= 1'b0;
      tm_boundary_q <= 1'b0;
    end else if (!tm_on) begin
      tm_bit_acc_q  <= 32'd0;
      tm_sample_q   <= 1'b0;
      tm_bit_q      <= 1'b0;
      tm_boundary_q <= 1'b0;
    end else begin
      tm_bit_acc_q  <= tm_bit_sum[31:0];
      tm_boundary_q <= tm_wrap;
      if (tm_mid) begin
        tm_sample_q <= tm_data_sync;
      end
      if (tm_wrap) begin
        tm_bit_q <= tm_sample_q;
      end
    end
  end

  // subcarrier NCO and its sine
  reg [31:0] tm_sc_acc_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tm_sc_acc_q <= 32'd0;
    end else if (!tm_on) begin
      tm_sc_acc_q <= 32'd0;
    end else begin
      tm_sc_acc_q <= tm_sc_acc_q + tm_sc_freq;
    end
  end

  wire signed [15:0] tm_sine;

  // verilator lint_off PINCONNECTEMPTY
  // the cosine output is not needed
  rbx_sincos #(
      .PHASE_W(RBX_TRIG_PHASE_W),
      .OUT_W  (RBX_TRIG_W)
  ) u_sine (
      .clk  (clk),
      .rst_n(rst_n),
      .phase(tm_sc_acc_q[31:32-RBX_TRIG_PHASE_W]),
      .sin  (tm_sine),
      .cos  ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // signed telemetry signal
  wire signed [15:0] tm_wave = tm_subcarrier ? tm_sine : TM_ONE;

  assign tm_signal   = !tm_on ? 16'sd0 : tm_bit_q ? tm_wave : -tm_wave;
  assign tm_clk      = tm_bit_acc_q[31];
  assign tm_bit      = tm_bit_q;
  assign tm_boundary = tm_boundary_q;

endmodule
