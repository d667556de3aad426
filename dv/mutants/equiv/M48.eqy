# rbx_rdll_gen against its copy with mutant M48 applied, run by dv/mutants/equiv/run.sh
# M48 changes the range-clock bit for an index that selects no component. The register file
# refuses RCLK 6 and 7, so a wrapper folds those two indices onto 5 on both sides, and the proof
# covers every index that the generator can be given.

[gold]
read -incdir gold/include
read -sv gold/units/rbx_rdll_gen.v
read -sv <<EOT
module rdll_gen_legal_index (
    input wire clk, input wire rst_n, input wire gen_en, input wire [39:0] gen_freq,
    input wire gen_composite, input wire [2:0] gen_rclk_index, input wire [41:0] gen_len,
    input wire [47:0] gen_weight, input wire [383:0] gen_seq, input wire gen_load_req,
    input wire gen_load_cancel, input wire [35:0] gen_load_phase, output wire [39:0] gen_phase,
    output wire gen_chip_end, output wire gen_chip_prev, output wire gen_chip,
    output wire gen_chip_next, output wire [35:0] gen_comp_phase, output wire [47:0] gen_chip_count,
    output wire gen_load_pending, output wire gen_load_done);
  wire [2:0] legal = (gen_rclk_index > 3'd5) ? 3'd5 : gen_rclk_index;
  rbx_rdll_gen u_gen (.clk(clk), .rst_n(rst_n), .gen_en(gen_en), .gen_freq(gen_freq),
      .gen_composite(gen_composite), .gen_rclk_sel(legal), .gen_len(gen_len),
      .gen_weight(gen_weight), .gen_seq(gen_seq), .gen_load_req(gen_load_req),
      .gen_load_cancel(gen_load_cancel), .gen_load_phase(gen_load_phase), .gen_phase(gen_phase),
      .gen_chip_end(gen_chip_end), .gen_chip_prev(gen_chip_prev), .gen_chip(gen_chip),
      .gen_chip_next(gen_chip_next), .gen_comp_phase(gen_comp_phase),
      .gen_chip_count(gen_chip_count), .gen_load_pending(gen_load_pending),
      .gen_load_done(gen_load_done));
endmodule
EOT
prep -top rdll_gen_legal_index
flatten
opt_clean

[gate]
read -incdir gate/include
read -sv gate/units/rbx_rdll_gen.v
read -sv <<EOT
module rdll_gen_legal_index (
    input wire clk, input wire rst_n, input wire gen_en, input wire [39:0] gen_freq,
    input wire gen_composite, input wire [2:0] gen_rclk_index, input wire [41:0] gen_len,
    input wire [47:0] gen_weight, input wire [383:0] gen_seq, input wire gen_load_req,
    input wire gen_load_cancel, input wire [35:0] gen_load_phase, output wire [39:0] gen_phase,
    output wire gen_chip_end, output wire gen_chip_prev, output wire gen_chip,
    output wire gen_chip_next, output wire [35:0] gen_comp_phase, output wire [47:0] gen_chip_count,
    output wire gen_load_pending, output wire gen_load_done);
  wire [2:0] legal = (gen_rclk_index > 3'd5) ? 3'd5 : gen_rclk_index;
  rbx_rdll_gen u_gen (.clk(clk), .rst_n(rst_n), .gen_en(gen_en), .gen_freq(gen_freq),
      .gen_composite(gen_composite), .gen_rclk_sel(legal), .gen_len(gen_len),
      .gen_weight(gen_weight), .gen_seq(gen_seq), .gen_load_req(gen_load_req),
      .gen_load_cancel(gen_load_cancel), .gen_load_phase(gen_load_phase), .gen_phase(gen_phase),
      .gen_chip_end(gen_chip_end), .gen_chip_prev(gen_chip_prev), .gen_chip(gen_chip),
      .gen_chip_next(gen_chip_next), .gen_comp_phase(gen_comp_phase),
      .gen_chip_count(gen_chip_count), .gen_load_pending(gen_load_pending),
      .gen_load_done(gen_load_done));
endmodule
EOT
prep -top rdll_gen_legal_index
flatten
opt_clean

[match rdll_gen_legal_index]
gold-nomatch legal
gold-nomatch u_gen.gen_clock_bit

[strategy sat]
use sat
depth 5
