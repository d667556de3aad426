// Two-flop synchronizer
module rbx_sync #(
    parameter integer W = 1,
    parameter [W-1:0] RESET_VAL = {W{1'b0}}
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [W-1:0] d,
    output wire [W-1:0] q
);

  reg [W-1:0] sync_meta_q;
  reg [W-1:0] sync_out_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_meta_q <= RESET_VAL;
      sync_out_q  <= RESET_VAL;
    end else begin
      sync_meta_q <= d;
      sync_out_q  <= sync_meta_q;
    end
  end

  assign q = sync_out_q;

endmodule
