// Proof harness of rbx_mul in the ratio unit's four-stage quarter form, at 8 by 5 bits
module fv_mul (
    input logic              clk,
    input logic              rst_n,
    input logic              in_valid,
    input logic signed [7:0] a,
    input logic signed [4:0] b
);

  logic               out_valid;
  logic signed [12:0] p;

  logic               first = 1'b1;
  always @(posedge clk) first <= 1'b0;
  always @(*) if (first) assume (!rst_n);

  rbx_mul #(
      .A_W   (8),
      .B_W   (5),
      .STAGES(4)
  ) u_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .a        (a),
      .b        (b),
      .out_valid(out_valid),
      .p        (p)
  );

  // operands four clocks back, and how many clocks since reset
  logic signed [7:0] a_delay     [4];
  logic signed [4:0] b_delay     [4];
  logic        [3:0] valid_delay;
  logic        [2:0] age;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < 4; i++) begin
        a_delay[i] <= '0;
        b_delay[i] <= '0;
      end
      valid_delay <= '0;
      age <= '0;
    end else begin
      a_delay[0] <= a;
      b_delay[0] <= b;
      for (int i = 1; i < 4; i++) begin
        a_delay[i] <= a_delay[i-1];
        b_delay[i] <= b_delay[i-1];
      end
      valid_delay <= {valid_delay[2:0], in_valid};
      if (age != 3'd4) age <= age + 3'd1;
    end
  end

  logic valid_ok;
  logic product_ok;

  assign valid_ok   = out_valid == valid_delay[3];
  assign product_ok = (age != 3'd4) || (p == a_delay[3] * b_delay[3]);

`ifdef FORMAL
  always @(*) begin
    if (rst_n && !first) begin
      assert (valid_ok);
      assert (product_ok);
    end
  end
`else
  a_valid :
  assert property (@(posedge clk) disable iff (!rst_n) valid_ok);
  a_product :
  assert property (@(posedge clk) disable iff (!rst_n) product_ok);
`endif

endmodule
