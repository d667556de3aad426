// Register-file testbench in the command-receiver build.
`timescale 1ns / 1ps
module tb_rbx_regs_cmdrx;
  tb_rbx_regs #(.BUILD(2)) u_tb ();
endmodule
