// Phase of the 8 Msps strobe, counted in clocks from the core reset
module rbx_strobe (
    input  wire       clk,
    input  wire       rst_n,
    output wire [2:0] strobe_phase
);

  reg [2:0] strobe_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strobe_count_q <= 3'd0;
    end else begin
      strobe_count_q <= strobe_count_q + 3'd1;
    end
  end

  assign strobe_phase = strobe_count_q;

endmodule
