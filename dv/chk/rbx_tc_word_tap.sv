// Symbol word in use of each telecommand demodulator, for the serial checker at the ports
package rbx_tc_word_pkg;
  localparam int SLOTS = 16;
  // Each tap registers its instance path once and then stores into its own slot, so that no
  // string lookup runs every clock.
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

  wire [39:0] word = {stat_data[32*RBX_TCD_S_SYM_FREQ_HI+:8], stat_data[32*RBX_TCD_S_SYM_FREQ_LO+:32]};

  int slot = -1;
  initial begin
    slot = rbx_tc_word_pkg::slot_of.num();
    rbx_tc_word_pkg::slot_of[$sformatf("%m")] = slot;
    rbx_tc_word_pkg::slot_word[slot] = longint'(word);
  end

  // The status word is a register output, so it changes only after an edge, and a reader on the
  // rising edge sees the word of the clock that edge ends. A store on the falling edge would make
  // the whole design settle on both edges in the Verilator model.
  always @(word) if (slot >= 0) rbx_tc_word_pkg::slot_word[slot] = longint'(word);

endmodule
