// Gardner timing detector of the suppressed-carrier demodulator
//
// The detector takes the matched filter's two outputs a symbol and forms, at each symbol instant,
// e = I(mid) (I(k-1) - I(k)) + Q(mid) (Q(k-1) - Q(k)), with the quadrature term dropped for BPSK.
// One multiplier takes the in-phase product and then the quadrature one. The sum is rounded half
// to even to 2^-17 of its LSB, where it cannot overflow, and leaves with a one-clock strobe.
module rbx_sctc_gardner (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        qpsk,
    input  wire        in_valid,
    input  wire [17:0] in_i,
    input  wire [17:0] in_q,
    input  wire        in_symbol,
    output wire        out_valid,
    output wire [19:0] out_error
);

  // verilator lint_off UNUSEDPARAM
  // shared include, this module uses only some of its fields
  `include "rbx_sctc_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer W = RBX_SCTC_FILT_W;
  localparam integer DIFF_W = W + 1;
  localparam integer PROD_W = DIFF_W + W;
  localparam integer SUM_W = PROD_W;
  localparam integer DROP = RBX_SCTC_TED_DROP;
  localparam integer OUT_W = RBX_SCTC_TED_W;

  // last symbol and the mid sample after it
  reg signed [W-1:0] ted_prev_i_q;
  reg signed [W-1:0] ted_prev_q_q;
  reg signed [W-1:0] ted_mid_i_q;
  reg signed [W-1:0] ted_mid_q_q;
  reg ted_have_prev_q;
  reg ted_have_mid_q;

  // differences of the symbols, with the mid sample
  reg signed [DIFF_W-1:0] ted_diff_i_s1;
  reg signed [DIFF_W-1:0] ted_diff_q_s1;
  reg signed [W-1:0] ted_mid_i_s1;
  reg signed [W-1:0] ted_mid_q_s1;
  reg ted_go_s1;

  wire signed [DIFF_W-1:0] ted_diff_i = {ted_prev_i_q[W-1], ted_prev_i_q} - {in_i[W-1], in_i};
  wire signed [DIFF_W-1:0] ted_diff_q = {ted_prev_q_q[W-1], ted_prev_q_q} - {in_q[W-1], in_q};
  wire ted_take_symbol = in_valid & in_symbol;
  wire ted_take_mid = in_valid & ~in_symbol;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ted_prev_i_q    <= {W{1'b0}};
      ted_prev_q_q    <= {W{1'b0}};
      ted_mid_i_q     <= {W{1'b0}};
      ted_mid_q_q     <= {W{1'b0}};
      ted_have_prev_q <= 1'b0;
      ted_have_mid_q  <= 1'b0;
      ted_diff_i_s1   <= {DIFF_W{1'b0}};
      ted_diff_q_s1   <= {DIFF_W{1'b0}};
      ted_mid_i_s1    <= {W{1'b0}};
      ted_mid_q_s1    <= {W{1'b0}};
      ted_go_s1       <= 1'b0;
    end else begin
      ted_go_s1 <= ted_take_symbol & ted_have_mid_q;
      if (ted_take_symbol) begin
        ted_prev_i_q    <= in_i;
        ted_prev_q_q    <= in_q;
        ted_have_prev_q <= 1'b1;
        ted_have_mid_q  <= 1'b0;
        ted_diff_i_s1   <= ted_diff_i;
        ted_diff_q_s1   <= qpsk ? ted_diff_q : {DIFF_W{1'b0}};
        ted_mid_i_s1    <= ted_mid_i_q;
        ted_mid_q_s1    <= ted_mid_q_q;
      end
      if (ted_take_mid) begin
        ted_mid_i_q    <= in_i;
        ted_mid_q_q    <= in_q;
        ted_have_mid_q <= ted_have_prev_q;
      end
    end
  end

  // quadrature operands wait a clock for the multiplier
  reg signed [DIFF_W-1:0] ted_diff_q_s2;
  reg signed [W-1:0] ted_mid_q_s2;
  reg ted_second_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ted_diff_q_s2 <= {DIFF_W{1'b0}};
      ted_mid_q_s2  <= {W{1'b0}};
      ted_second_s2 <= 1'b0;
    end else begin
      ted_second_s2 <= ted_go_s1;
      if (ted_go_s1) begin
        ted_diff_q_s2 <= ted_diff_q_s1;
        ted_mid_q_s2  <= ted_mid_q_s1;
      end
    end
  end

  wire ted_mul_valid;
  wire signed [PROD_W-1:0] ted_product;

  rbx_mul #(
      .A_W(DIFF_W),
      .B_W(W),
      .STAGES(RBX_SCTC_MF_MUL_STAGES)
  ) u_mul (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(ted_go_s1 | ted_second_s2),
      .a(ted_second_s2 ? ted_diff_q_s2 : ted_diff_i_s1),
      .b(ted_second_s2 ? ted_mid_q_s2 : ted_mid_i_s1),
      .out_valid(ted_mul_valid),
      .p(ted_product)
  );

  // sum of the two products
  reg signed [SUM_W-1:0] ted_sum_q;
  reg ted_half_q;
  reg ted_done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ted_sum_q  <= {SUM_W{1'b0}};
      ted_half_q <= 1'b0;
      ted_done_q <= 1'b0;
    end else begin
      ted_done_q <= ted_mul_valid & ted_half_q;
      if (ted_mul_valid) begin
        ted_half_q <= ~ted_half_q;
        if (ted_half_q) begin
          ted_sum_q <= ted_sum_q + ted_product;
        end else begin
          ted_sum_q <= ted_product;
        end
      end
    end
  end

  // Round half to even. Each product stays below 2^35 in magnitude, so the sum fits the product
  // width and the rounded sum stays within plus or minus 2^19 - 1, with no saturation.
  wire ted_up = ted_sum_q[DROP-1] & ((|ted_sum_q[DROP-2:0]) | ted_sum_q[DROP]);
  wire signed [OUT_W-1:0] ted_rounded = ted_sum_q[SUM_W-1:DROP] + {{(OUT_W - 1) {1'b0}}, ted_up};

  reg [OUT_W-1:0] ted_out_q;
  reg ted_out_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ted_out_q       <= {OUT_W{1'b0}};
      ted_out_valid_q <= 1'b0;
    end else begin
      ted_out_valid_q <= ted_done_q;
      if (ted_done_q) begin
        ted_out_q <= ted_rounded;
      end
    end
  end

  assign out_valid = ted_out_valid_q;
  assign out_error = ted_out_q;

endmodule
