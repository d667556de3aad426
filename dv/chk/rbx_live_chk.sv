// Live flops of the reset controller against a model of the reset nets they stand for
module rbx_live_chk (
    input logic       clk,
    input logic       core_rst_n,
    input logic       core_live,
    input logic [1:0] chan_reset,
    input logic [1:0] chan_live
);

  // each channel's reset flop, as the interface specification gives it
  logic [1:0] chan_rst_model;

  always @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) chan_rst_model <= 2'b00;
    else chan_rst_model <= ~chan_reset;
  end

  int unsigned fail_count = 0;
  bit armed = 1'b0;

  always @(posedge clk) begin
    armed <= 1'b1;
    if (armed && core_live !== core_rst_n) begin
      fail_count++;
      $error("live: core_live %b, core reset net %b", core_live, core_rst_n);
    end
    if (armed && chan_live !== chan_rst_model) begin
      fail_count++;
      $error("live: chan_live %b, channel reset nets %b", chan_live, chan_rst_model);
    end
  end

endmodule
