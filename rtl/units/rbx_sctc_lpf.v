// Fixed 19-tap low-pass FIR of the suppressed-carrier front end
//
// The filter runs at the rate of its input strobe and has no multiplier. Each rail pre-adds its
// nine symmetric pairs, forms every tap product from at most three signed shifts, and sums the ten
// products in a tree of two registered levels. The sum in units of 2^-10 is rounded half to even
// and saturated to the stream width, and out_sat marks an output in which either rail saturated.
module rbx_sctc_lpf (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        in_valid,
    input  wire [17:0] in_i,
    input  wire [17:0] in_q,
    output wire        out_valid,
    output wire [17:0] out_i,
    output wire [17:0] out_q,
    output wire        out_sat
);

  // verilator lint_off UNUSEDPARAM
  // shared include, this module uses only some of its fields
  `include "rbx_sctc_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer W = RBX_SCTC_FILT_W;
  localparam integer PAIR_W = W + 1;
  localparam integer PROD_W = PAIR_W + RBX_SCTC_LPF_FRAC + 1;
  localparam integer ACC_W = PROD_W;
  localparam integer ROUND_W = ACC_W - RBX_SCTC_LPF_FRAC + 1;
  localparam integer LATENCY = 5;
  localparam signed [ROUND_W-1:0] OUT_MAX = (1 <<< (W - 1)) - 1;
  localparam signed [ROUND_W-1:0] OUT_MIN = -(1 <<< (W - 1));

  reg [LATENCY-1:0] lpf_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lpf_valid_q <= {LATENCY{1'b0}};
    end else begin
      lpf_valid_q <= {lpf_valid_q[LATENCY-2:0], in_valid};
    end
  end

  wire [2*W-1:0] lpf_in = {in_q, in_i};
  wire [2*W-1:0] lpf_result;
  wire [    1:0] lpf_rail_sat;

  genvar rail;
  generate
    for (rail = 0; rail < 2; rail = rail + 1) begin : g_rail
      // delay line, newest sample in tap 0
      reg signed [W-1:0] lpf_line_q[0:RBX_SCTC_LPF_TAPS-1];
      integer n;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          for (n = 0; n < RBX_SCTC_LPF_TAPS; n = n + 1) lpf_line_q[n] <= {W{1'b0}};
        end else if (in_valid) begin
          lpf_line_q[0] <= lpf_in[rail*W+:W];
          for (n = 1; n < RBX_SCTC_LPF_TAPS; n = n + 1) lpf_line_q[n] <= lpf_line_q[n-1];
        end
      end

      // symmetric pairs
      reg signed [PAIR_W-1:0] lpf_pair_s1[0:9];
      integer p;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          for (p = 0; p < 10; p = p + 1) lpf_pair_s1[p] <= {PAIR_W{1'b0}};
        end else begin
          for (p = 0; p < 9; p = p + 1) begin
            lpf_pair_s1[p] <= {lpf_line_q[p][W-1], lpf_line_q[p]} +
                {lpf_line_q[RBX_SCTC_LPF_TAPS-1-p][W-1], lpf_line_q[RBX_SCTC_LPF_TAPS-1-p]};
          end
          lpf_pair_s1[9] <= {lpf_line_q[9][W-1], lpf_line_q[9]};
        end
      end

      // tap products as signed shifts
      wire signed [PROD_W-1:0] lpf_x0 = {
        {(PROD_W - PAIR_W) {lpf_pair_s1[0][PAIR_W-1]}}, lpf_pair_s1[0]
      };
      wire signed [PROD_W-1:0] lpf_x1 = {
        {(PROD_W - PAIR_W) {lpf_pair_s1[1][PAIR_W-1]}}, lpf_pair_s1[1]
      };
      wire signed [PROD_W-1:0] lpf_x2 = {
        {(PROD_W - PAIR_W) {lpf_pair_s1[2][PAIR_W-1]}}, lpf_pair_s1[2]
      };
      wire signed [PROD_W-1:0] lpf_x3 = {
        {(PROD_W - PAIR_W) {lpf_pair_s1[3][PAIR_W-1]}}, lpf_pair_s1[3]
      };
      wire signed [PROD_W-1:0] lpf_x4 = {
        {(PROD_W - PAIR_W) {lpf_pair_s1[4][PAIR_W-1]}}, lpf_pair_s1[4]
      };
      wire signed [PROD_W-1:0] lpf_x5 = {
        {(PROD_W - PAIR_W) {lpf_pair_s1[5][PAIR_W-1]}}, lpf_pair_s1[5]
      };
      wire signed [PROD_W-1:0] lpf_x6 = {
        {(PROD_W - PAIR_W) {lpf_pair_s1[6][PAIR_W-1]}}, lpf_pair_s1[6]
      };
      wire signed [PROD_W-1:0] lpf_x7 = {
        {(PROD_W - PAIR_W) {lpf_pair_s1[7][PAIR_W-1]}}, lpf_pair_s1[7]
      };
      wire signed [PROD_W-1:0] lpf_x8 = {
        {(PROD_W - PAIR_W) {lpf_pair_s1[8][PAIR_W-1]}}, lpf_pair_s1[8]
      };
      wire signed [PROD_W-1:0] lpf_x9 = {
        {(PROD_W - PAIR_W) {lpf_pair_s1[9][PAIR_W-1]}}, lpf_pair_s1[9]
      };

      reg signed [PROD_W-1:0] lpf_prod_s2[0:9];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          for (p = 0; p < 10; p = p + 1) lpf_prod_s2[p] <= {PROD_W{1'b0}};
        end else begin
          lpf_prod_s2[0] <= -(lpf_x0 <<< 1);
          lpf_prod_s2[1] <= (lpf_x1 <<< 2) - lpf_x1;
          lpf_prod_s2[2] <= lpf_x2 <<< 2;
          lpf_prod_s2[3] <= -(lpf_x3 <<< 4) - lpf_x3;
          lpf_prod_s2[4] <= (lpf_x4 <<< 2) - lpf_x4;
          lpf_prod_s2[5] <= (lpf_x5 <<< 6) - (lpf_x5 <<< 4) - lpf_x5;
          lpf_prod_s2[6] <= -(lpf_x6 <<< 6) + (lpf_x6 <<< 3) + (lpf_x6 <<< 1);
          lpf_prod_s2[7] <= -(lpf_x7 <<< 6) - (lpf_x7 <<< 4);
          lpf_prod_s2[8] <= (lpf_x8 <<< 8) + (lpf_x8 <<< 6) - (lpf_x8 <<< 4);
          lpf_prod_s2[9] <= (lpf_x9 <<< 9) + (lpf_x9 <<< 7) - (lpf_x9 <<< 5);
        end
      end

      // adder tree
      reg signed [ACC_W-1:0] lpf_part_s3[0:3];
      reg signed [ACC_W-1:0] lpf_sum_s4;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          for (p = 0; p < 4; p = p + 1) lpf_part_s3[p] <= {ACC_W{1'b0}};
          lpf_sum_s4 <= {ACC_W{1'b0}};
        end else begin
          lpf_part_s3[0] <= lpf_prod_s2[0] + lpf_prod_s2[1] + lpf_prod_s2[2];
          lpf_part_s3[1] <= lpf_prod_s2[3] + lpf_prod_s2[4] + lpf_prod_s2[5];
          lpf_part_s3[2] <= lpf_prod_s2[6] + lpf_prod_s2[7];
          lpf_part_s3[3] <= lpf_prod_s2[8] + lpf_prod_s2[9];
          lpf_sum_s4 <= lpf_part_s3[0] + lpf_part_s3[1] + lpf_part_s3[2] + lpf_part_s3[3];
        end
      end

      // round half to even, saturate
      wire lpf_up = lpf_sum_s4[RBX_SCTC_LPF_FRAC-1] &
          ((|lpf_sum_s4[RBX_SCTC_LPF_FRAC-2:0]) | lpf_sum_s4[RBX_SCTC_LPF_FRAC]);
      wire signed [ROUND_W-1:0] lpf_rounded = {
        lpf_sum_s4[ACC_W-1], lpf_sum_s4[ACC_W-1:RBX_SCTC_LPF_FRAC]
      } + {{(ROUND_W - 1) {1'b0}}, lpf_up};
      wire lpf_high = lpf_rounded > OUT_MAX;
      wire lpf_low = lpf_rounded < OUT_MIN;

      assign lpf_result[rail*W+:W] = lpf_high ? OUT_MAX[W-1:0] :
          lpf_low ? OUT_MIN[W-1:0] : lpf_rounded[W-1:0];
      assign lpf_rail_sat[rail] = lpf_high | lpf_low;
    end
  endgenerate

  // output register
  reg [2*W-1:0] lpf_out_q;
  reg lpf_out_valid_q;
  reg lpf_out_sat_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lpf_out_q       <= {(2 * W) {1'b0}};
      lpf_out_valid_q <= 1'b0;
      lpf_out_sat_q   <= 1'b0;
    end else begin
      lpf_out_valid_q <= lpf_valid_q[LATENCY-1];
      lpf_out_sat_q   <= lpf_valid_q[LATENCY-1] & (|lpf_rail_sat);
      if (lpf_valid_q[LATENCY-1]) begin
        lpf_out_q <= lpf_result;
      end
    end
  end

  assign out_valid = lpf_out_valid_q;
  assign out_i = lpf_out_q[W-1:0];
  assign out_q = lpf_out_q[2*W-1:W];
  assign out_sat = lpf_out_sat_q;

endmodule
