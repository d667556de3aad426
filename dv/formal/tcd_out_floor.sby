# Proof of the serial floors by k-induction over 52 clocks, with H from 6 to 12 clocks and each half of sym_half up to 16 clocks
[options]
mode prove
depth 52

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top fv_tcd_out_floor rbx_fifo.v rbx_tcd_out.v rbx_tcd_out_floor_props.sv fv_tcd_out_floor.sv
prep -top fv_tcd_out_floor

[files]
../../rtl/common/rbx_fifo.v
../../rtl/units/rbx_tcd_out.v
../../rtl/include/rbx_defs.vh
../../rtl/include/rbx_tcd_regs.vh
rbx_tcd_out_floor_props.sv
fv_tcd_out_floor.sv
