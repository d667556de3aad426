// Proof harness of rbx_divu with an 11-bit numerator and a 4-bit divisor, by default as the ratio unit uses it
// (3 bits a clock from side-by-side compares)
module fv_divu #(
    parameter integer BITS_PER_CLK = 3,
    parameter integer PARALLEL = 1,
    parameter integer SPLIT_W = 0
) (
    input logic        clk,
    input logic        rst_n,
    input logic        start,
    input logic [10:0] num,
    input logic [ 3:0] den
);

  localparam integer STEPS = (11 + BITS_PER_CLK - 1) / BITS_PER_CLK + ((SPLIT_W > 0) ? 1 : 0);

  logic        busy;
  logic        done;
  logic [10:0] quo;
  logic [ 3:0] rem;

  logic        first = 1'b1;
  always @(posedge clk) first <= 1'b0;
  always @(*) if (first) assume (!rst_n);

  rbx_divu #(
      .NUM_W       (11),
      .DEN_W       (4),
      .BITS_PER_CLK(BITS_PER_CLK),
      .PARALLEL    (PARALLEL),
      .SPLIT_W     (SPLIT_W)
  ) u_div (
      .clk  (clk),
      .rst_n(rst_n),
      .start(start),
      .num  (num),
      .den  (den),
      .busy (busy),
      .done (done),
      .quo  (quo),
      .rem  (rem)
  );

  // operands of the latest start
  logic [10:0] start_num;
  logic [ 3:0] start_den;
  logic        started;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_num <= '0;
      start_den <= '0;
      started   <= 1'b0;
    end else if (start) begin
      start_num <= num;
      start_den <= den;
      started   <= 1'b1;
    end
  end

  wire [14:0] product = {4'd0, quo} * {11'd0, start_den} + {11'd0, rem};

  logic started_ok;
  logic result_ok;

  assign started_ok = !done || started;
  assign result_ok = !done || ((start_den == 4'd0) ? (quo == '1) :
      (product == {4'd0, start_num} && rem < start_den));

`ifdef FORMAL
  always @(*) begin
    if (rst_n && !first) begin
      assert (started_ok);
      assert (result_ok);
      // step count in range, a strengthening invariant for the induction
      assert (!u_div.div_busy_q || (u_div.div_count_q != 0 && u_div.div_count_q <= STEPS));
    end
  end
`else
  a_started :
  assert property (@(posedge clk) disable iff (!rst_n) started_ok);
  a_result :
  assert property (@(posedge clk) disable iff (!rst_n) result_ok);
`endif

endmodule
