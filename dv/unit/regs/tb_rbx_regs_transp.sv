// Register-file testbench in the transparent build.
`timescale 1ns / 1ps
module tb_rbx_regs_transp;
  tb_rbx_regs #(.BUILD(1)) u_tb ();
endmodule
