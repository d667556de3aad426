// Pipelined signed multiplier
//
// The inputs and the product are registered. With three stages the A operand is split in two halves
// whose partial products are registered separately and added in the last stage, so no single clock
// carries a full-width multiply. From four stages B is split too: four quarter products are
// registered, summed in pairs into the two half products, and those are added in the fourth stage.
// Stages beyond four only delay the product.
module rbx_mul #(
    parameter integer A_W = 16,
    parameter integer B_W = 16,
    parameter integer STAGES = 3
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      in_valid,
    input  wire signed [    A_W-1:0] a,
    input  wire signed [    B_W-1:0] b,
    output wire                      out_valid,
    output wire signed [A_W+B_W-1:0] p
);

  localparam integer P_W = A_W + B_W;
  localparam integer LO_W = A_W / 2;
  localparam integer HI_W = A_W - LO_W;
  localparam integer B_LO_W = B_W / 2;
  localparam integer B_HI_W = B_W - B_LO_W;
  localparam integer EXTRA = (STAGES > 4) ? STAGES - 4 : 0;

  // input registers
  reg signed [A_W-1:0] mul_a_s1;
  reg signed [B_W-1:0] mul_b_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_a_s1 <= {A_W{1'b0}};
      mul_b_s1 <= {B_W{1'b0}};
    end else begin
      mul_a_s1 <= a;
      mul_b_s1 <= b;
    end
  end

  // valid pipe
  reg [STAGES-1:0] mul_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_valid_q <= {STAGES{1'b0}};
    end else begin
      mul_valid_q <= {mul_valid_q[STAGES-2:0], in_valid};
    end
  end

  assign out_valid = mul_valid_q[STAGES-1];

  wire signed [P_W-1:0] mul_product;

  generate
    if (STAGES < 3) begin : g_two
      reg signed [P_W-1:0] mul_p_s2;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mul_p_s2 <= {P_W{1'b0}};
        end else begin
          mul_p_s2 <= mul_a_s1 * mul_b_s1;
        end
      end

      assign mul_product = mul_p_s2;
    end else if (STAGES == 3) begin : g_split
      // partial products
      wire signed [LO_W:0] mul_a_lo = {1'b0, mul_a_s1[LO_W-1:0]};
      wire signed [HI_W-1:0] mul_a_hi = mul_a_s1[A_W-1:LO_W];
      reg signed [LO_W+B_W:0] mul_pp_lo_s2;
      reg signed [HI_W+B_W-1:0] mul_pp_hi_s2;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mul_pp_lo_s2 <= {(LO_W + B_W + 1) {1'b0}};
          mul_pp_hi_s2 <= {(HI_W + B_W) {1'b0}};
        end else begin
          mul_pp_lo_s2 <= mul_a_lo * mul_b_s1;
          mul_pp_hi_s2 <= mul_a_hi * mul_b_s1;
        end
      end

      // sum of partial products
      wire signed [P_W-1:0] mul_lo_ext = {
        {(P_W - LO_W - B_W - 1) {mul_pp_lo_s2[LO_W+B_W]}}, mul_pp_lo_s2
      };
      wire signed [P_W-1:0] mul_hi_ext = {mul_pp_hi_s2, {LO_W{1'b0}}};
      reg signed [P_W-1:0] mul_p_s3;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mul_p_s3 <= {P_W{1'b0}};
        end else begin
          mul_p_s3 <= mul_hi_ext + mul_lo_ext;
        end
      end

      assign mul_product = mul_p_s3;
    end else begin : g_quarter
      // quarter products, the low halves taken as unsigned
      wire signed [LO_W:0] mul_a_lo = {1'b0, mul_a_s1[LO_W-1:0]};
      wire signed [HI_W-1:0] mul_a_hi = mul_a_s1[A_W-1:LO_W];
      wire signed [B_LO_W:0] mul_b_lo = {1'b0, mul_b_s1[B_LO_W-1:0]};
      wire signed [B_HI_W-1:0] mul_b_hi = mul_b_s1[B_W-1:B_LO_W];
      reg signed [LO_W+B_LO_W+1:0] mul_pp_ll_s2;
      reg signed [LO_W+B_HI_W:0] mul_pp_lh_s2;
      reg signed [HI_W+B_LO_W:0] mul_pp_hl_s2;
      reg signed [HI_W+B_HI_W-1:0] mul_pp_hh_s2;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mul_pp_ll_s2 <= {(LO_W + B_LO_W + 2) {1'b0}};
          mul_pp_lh_s2 <= {(LO_W + B_HI_W + 1) {1'b0}};
          mul_pp_hl_s2 <= {(HI_W + B_LO_W + 1) {1'b0}};
          mul_pp_hh_s2 <= {(HI_W + B_HI_W) {1'b0}};
        end else begin
          mul_pp_ll_s2 <= mul_a_lo * mul_b_lo;
          mul_pp_lh_s2 <= mul_a_lo * mul_b_hi;
          mul_pp_hl_s2 <= mul_a_hi * mul_b_lo;
          mul_pp_hh_s2 <= mul_a_hi * mul_b_hi;
        end
      end

      // half products, A low and A high times all of B
      reg signed [  LO_W+B_W:0] mul_pp_lo_s3;
      reg signed [HI_W+B_W-1:0] mul_pp_hi_s3;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mul_pp_lo_s3 <= {(LO_W + B_W + 1) {1'b0}};
          mul_pp_hi_s3 <= {(HI_W + B_W) {1'b0}};
        end else begin
          mul_pp_lo_s3 <= {{(B_HI_W - 1) {1'b0}}, mul_pp_ll_s2} + {mul_pp_lh_s2, {B_LO_W{1'b0}}};
          mul_pp_hi_s3 <= {{(B_HI_W - 1) {mul_pp_hl_s2[HI_W+B_LO_W]}}, mul_pp_hl_s2} +
              {mul_pp_hh_s2, {B_LO_W{1'b0}}};
        end
      end

      // sum of half products
      wire signed [P_W-1:0] mul_lo_ext = {
        {(P_W - LO_W - B_W - 1) {mul_pp_lo_s3[LO_W+B_W]}}, mul_pp_lo_s3
      };
      wire signed [P_W-1:0] mul_hi_ext = {mul_pp_hi_s3, {LO_W{1'b0}}};
      reg signed [P_W-1:0] mul_p_s4;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mul_p_s4 <= {P_W{1'b0}};
        end else begin
          mul_p_s4 <= mul_hi_ext + mul_lo_ext;
        end
      end

      if (EXTRA > 0) begin : g_delay
        reg signed [P_W-1:0] mul_delay_q[0:EXTRA-1];
        integer i;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            for (i = 0; i < EXTRA; i = i + 1) mul_delay_q[i] <= {P_W{1'b0}};
          end else begin
            mul_delay_q[0] <= mul_p_s4;
            for (i = 1; i < EXTRA; i = i + 1) mul_delay_q[i] <= mul_delay_q[i-1];
          end
        end

        assign mul_product = mul_delay_q[EXTRA-1];
      end else begin : g_nodelay
        assign mul_product = mul_p_s4;
      end
    end
  endgenerate

  assign p = mul_product;

endmodule
