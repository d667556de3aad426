// Halfband count from the symbol word
//
// The symbol NCO advances by the word every clock, so Rs = word x 64 MHz / 2^32, and the ratio
// after k halfbands is r = 8 Msps / (2^k Rs) = 2^29 / (2^k word). We pick the k that puts r in
// 4.0016 < r <= 8.0032 by comparing the word with the lower edge of each band. A word above band 0
// gives 0 and one below band 5 gives 6; the register checks keep such words out.
module rbx_sctc_krate (
    input  wire [31:0] sym_word,
    output wire [ 2:0] sym_k
);

  // verilator lint_off UNUSEDPARAM
  // shared include, this module uses only some of its fields
  `include "rbx_sctc_defs.vh"
  // verilator lint_on UNUSEDPARAM

  wire [5:0] krate_below;

  assign krate_below[0] = sym_word < RBX_SCTC_KEDGE_0;
  assign krate_below[1] = sym_word < RBX_SCTC_KEDGE_1;
  assign krate_below[2] = sym_word < RBX_SCTC_KEDGE_2;
  assign krate_below[3] = sym_word < RBX_SCTC_KEDGE_3;
  assign krate_below[4] = sym_word < RBX_SCTC_KEDGE_4;
  assign krate_below[5] = sym_word < RBX_SCTC_KEDGE_5;

  // the edges fall with k, so the flags form a thermometer code
  assign sym_k = {2'b00, krate_below[0]} + {2'b00, krate_below[1]} + {2'b00, krate_below[2]} +
      {2'b00, krate_below[3]} + {2'b00, krate_below[4]} + {2'b00, krate_below[5]};

endmodule
