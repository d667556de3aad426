# Bounded proof of the telecommand output stage with a 4-entry queue over 24 clocks: the queue fills, overflows and drains
[options]
mode bmc
depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top fv_tcd_out rbx_fifo.v rbx_tcd_out.v rbx_tcd_out_props.sv fv_tcd_out.sv
prep -top fv_tcd_out

[files]
../../rtl/common/rbx_fifo.v
../../rtl/units/rbx_tcd_out.v
../../rtl/include/rbx_defs.vh
../../rtl/include/rbx_tcd_regs.vh
rbx_tcd_out_props.sv
fv_tcd_out.sv
