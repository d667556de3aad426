// Turnaround ratio M*F = N*q + r with 0 <= r < N for a signed uplink word F
//
// The product goes through rbx_mul and then rbx_divu on its magnitude. A negative product is divided in
// one's complement (~P = -P-1), which turns floor division into q = ~quo and r = N-1-rem without a
// correction step. A new start abandons any computation in flight, and ready only rises for the latest.
module rbx_xnco_ratio (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        start,
    input  wire [39:0] word,
    input  wire [11:0] m,
    input  wire [11:0] n,
    output wire        busy,
    output wire        ready,
    output wire [39:0] q,
    output wire [11:0] r
);

  // verilator lint_off UNUSEDPARAM
  // the include file defines more names than this module uses
  `include "rbx_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer MUL_STAGES = 4;
  localparam integer PROD_W = RBX_NCO_W + RBX_MN_W + 1;
  // The magnitude fits PROD_W - 2 bits. One more keeps the divider's width a multiple of its three
  // bits a clock with a pad bit to spare.
  localparam integer NUM_W = PROD_W - 1;
  localparam integer BITS_PER_CLK = 3;

  // product M*F
  wire signed [PROD_W-1:0] ratio_prod;
  wire                     ratio_prod_valid;

  rbx_mul #(
      .A_W(RBX_NCO_W),
      .B_W(RBX_MN_W + 1),
      .STAGES(MUL_STAGES)
  ) u_mul (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(start),
      .a(word),
      .b({1'b0, m}),
      .out_valid(ratio_prod_valid),
      .p(ratio_prod)
  );

  // starts still in the multiplier
  reg [MUL_STAGES-1:0] ratio_inflight_q;
  reg [  RBX_MN_W-1:0] ratio_n_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ratio_inflight_q <= {MUL_STAGES{1'b0}};
      ratio_n_q <= {RBX_MN_W{1'b0}};
    end else begin
      ratio_inflight_q <= {ratio_inflight_q[MUL_STAGES-2:0], start};
      if (start) begin
        ratio_n_q <= n;
      end
    end
  end

  // magnitude in one's complement
  wire ratio_neg = ratio_prod[PROD_W-1];
  // verilator lint_off UNUSEDSIGNAL
  // the magnitude of M*F fits NUM_W bits
  wire [PROD_W-1:0] ratio_mag = ratio_neg ? ~ratio_prod : ratio_prod;
  // verilator lint_on UNUSEDSIGNAL

  reg ratio_div_neg_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ratio_div_neg_q <= 1'b0;
    end else if (ratio_prod_valid) begin
      ratio_div_neg_q <= ratio_neg;
    end
  end

  // quotient and remainder of the magnitude
  // verilator lint_off UNUSEDSIGNAL
  // q is kept modulo 2^40
  wire [NUM_W-1:0] ratio_quo;
  // verilator lint_on UNUSEDSIGNAL
  wire [RBX_MN_W-1:0] ratio_rem;
  wire ratio_div_busy;
  wire ratio_div_done;

  rbx_divu #(
      .NUM_W(NUM_W),
      .DEN_W(RBX_MN_W),
      .BITS_PER_CLK(BITS_PER_CLK),
      .PARALLEL(1)
  ) u_div (
      .clk  (clk),
      .rst_n(rst_n),
      .start(ratio_prod_valid),
      .num  (ratio_mag[NUM_W-1:0]),
      .den  (ratio_n_q),
      .busy (ratio_div_busy),
      .done (ratio_div_done),
      .quo  (ratio_quo),
      .rem  (ratio_rem)
  );

  wire ratio_pending = start | (|ratio_inflight_q);

  // floor result, q modulo 2^40
  reg [RBX_NCO_W-1:0] ratio_q_q;
  reg [RBX_MN_W-1:0] ratio_r_q;
  reg ratio_ready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ratio_q_q <= {RBX_NCO_W{1'b0}};
      ratio_r_q <= {RBX_MN_W{1'b0}};
      ratio_ready_q <= 1'b0;
    end else if (ratio_pending) begin
      ratio_ready_q <= 1'b0;
    end else if (ratio_div_done) begin
      ratio_q_q <= ratio_div_neg_q ? ~ratio_quo[RBX_NCO_W-1:0] : ratio_quo[RBX_NCO_W-1:0];
      ratio_r_q <= ratio_div_neg_q ? ratio_n_q - 1'b1 - ratio_rem : ratio_rem;
      ratio_ready_q <= 1'b1;
    end
  end

  assign busy  = ratio_pending | ratio_div_busy | ratio_div_done;
  assign ready = ratio_ready_q;
  assign q     = ratio_q_q;
  assign r     = ratio_r_q;

endmodule
