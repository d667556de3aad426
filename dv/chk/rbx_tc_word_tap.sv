// Symbol word in use of each telecommand demodulator, for the serial checker at the ports
package rbx_tc_word_pkg;
  localparam int SLOTS = 16;
  // Each tap registers its instance path once and then stores into its own slot, because a
  // string-keyed store every clock doubled the Verilator run time of the top-level tests.
  int slot_of[string];
  longint unsigned slot_word[SLOTS];
endpackage

module rbx_tc_word_tap #(
    parameter int NSTAT = 12
) (
    input logic                  clk,
    input logic [32*NSTAT-1:0]   stat_data
);

  `include "rbx_tcd_regs.vh"

  int slot;
  initial begin
    slot = rbx_tc_word_pkg::slot_of.num();
    rbx_tc_word_pkg::slot_of[$sformatf("%m")] = slot;
    rbx_tc_word_pkg::slot_word[slot] = 0;
  end

  // Stored on the falling edge, so that a reader on the rising edge never races the store. The
  // value is the word of the clock that the next rising edge ends.
  always @(negedge clk)
    rbx_tc_word_pkg::slot_word[slot] = longint'({
      stat_data[32*RBX_TCD_S_SYM_FREQ_HI+:8], stat_data[32*RBX_TCD_S_SYM_FREQ_LO+:32]
    });

endmodule
