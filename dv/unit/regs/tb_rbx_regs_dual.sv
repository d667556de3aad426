// Register-file testbench with two uplink channels.
`timescale 1ns / 1ps
module tb_rbx_regs_dual;
  tb_rbx_regs #(.CHANNELS(2)) u_tb ();
endmodule
