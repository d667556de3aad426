// Status words of a register group equal its read path's reset constants while the group is held
module rbx_stat_reset_chk #(
    parameter integer NSTAT = 1,
    parameter logic [32*NSTAT-1:0] STAT_RESET = '0,
    parameter bit PRESENT = 1'b1
) (
    input logic clk,
    input logic stat_live,
    input logic [32*NSTAT-1:0] stat_data
);

  int unsigned fail_count = 0;

  // the first edge samples the registers as they come up, before the power-up reset
  bit armed = 1'b0;

  always @(posedge clk) begin
    armed <= 1'b1;
    if (PRESENT && armed && stat_live === 1'b0) begin
      for (int w = 0; w < NSTAT; w++) begin
        if (stat_data[32*w+:32] !== STAT_RESET[32*w+:32]) begin
          fail_count++;
          $error("%m: status word %0d reads %h in reset, the read path gives %h", w,
                 stat_data[32*w+:32], STAT_RESET[32*w+:32]);
        end
      end
    end
  end

endmodule
