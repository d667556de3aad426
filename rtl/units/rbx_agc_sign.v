// Sign of a + b + c + 2 for the AGC word tests, where b and c are complements, so the sum is
// a - ~b - ~c. A carry-save stage makes two terms, and the upper half is summed for both carries
// into it while the lower half settles.
module rbx_agc_sign #(
    parameter integer W = 27
) (
    input  wire [W-1:0] a,
    input  wire [W-1:0] b,
    input  wire [W-1:0] c,
    output wire         negative
);

  localparam integer LOW_W = W / 2;
  localparam integer HIGH_W = W - LOW_W;

  // carry save, with the +2 as a one in the free low bit and a carry into the low half
  wire [W-1:0] sign_sum = a ^ b ^ c;
  wire [W-1:0] sign_carry = {
    (a[W-2:0] & b[W-2:0]) | (a[W-2:0] & c[W-2:0]) | (b[W-2:0] & c[W-2:0]), 1'b1
  };

  // verilator lint_off UNUSEDSIGNAL
  // only the carry out of the low half and the top bit of the high half are used
  wire [LOW_W:0] sign_low = {1'b0, sign_sum[LOW_W-1:0]} + {1'b0, sign_carry[LOW_W-1:0]} +
      {{LOW_W{1'b0}}, 1'b1};
  wire [HIGH_W-1:0] sign_high = sign_sum[W-1:LOW_W] + sign_carry[W-1:LOW_W];
  wire [HIGH_W-1:0] sign_high_up = sign_sum[W-1:LOW_W] + sign_carry[W-1:LOW_W] +
      {{(HIGH_W - 1) {1'b0}}, 1'b1};
  // verilator lint_on UNUSEDSIGNAL

  assign negative = sign_low[LOW_W] ? sign_high_up[HIGH_W-1] : sign_high[HIGH_W-1];

endmodule
