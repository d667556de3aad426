# Proof of the telecommand outputs under a free channel reset by induction over two clocks, with the release of a finishing bit left out
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top fv_tcd_out_hold rbx_fifo.v rbx_tcd_out.v rbx_tcd_hold_props.sv fv_tcd_out_hold.sv
prep -top fv_tcd_out_hold

[files]
../../rtl/common/rbx_fifo.v
../../rtl/units/rbx_tcd_out.v
../../rtl/include/rbx_defs.vh
../../rtl/include/rbx_tcd_regs.vh
rbx_tcd_hold_props.sv
fv_tcd_out_hold.sv
