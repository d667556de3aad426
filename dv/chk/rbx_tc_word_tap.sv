// Symbol word in use of each telecommand demodulator, for the serial checker at the ports
package rbx_tc_word_pkg;
  longint unsigned sym_word[string];
endpackage

module rbx_tc_word_tap #(
    parameter int NSTAT = 12
) (
    input logic                clk,
    input logic [32*NSTAT-1:0] stat_data
);

  `include "rbx_tcd_regs.vh"

  string key;
  initial begin
    key = $sformatf("%m");
    rbx_tc_word_pkg::sym_word[key] = 0;
  end

  // Stored on the falling edge, so that a reader on the rising edge never races the store. The
  // value is the word of the clock that the next rising edge ends.
  always @(negedge clk)
    rbx_tc_word_pkg::sym_word[key] = longint'({
      stat_data[32*RBX_TCD_S_SYM_FREQ_HI+:8], stat_data[32*RBX_TCD_S_SYM_FREQ_LO+:32]
    });

endmodule
