# The tcd_out_hold proof with a free constant nominal word of a 4 to 8 clock half symbol, so that the phase floors hold edges, by induction over two clocks
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D FREE_NOMINAL --top fv_tcd_out_hold rbx_fifo.v rbx_chan_rst.v rbx_tcd_out.v rbx_chan_rst_props.sv rbx_tcd_hold_props.sv fv_tcd_out_hold.sv
prep -top fv_tcd_out_hold

[files]
../../rtl/common/rbx_fifo.v
../../rtl/common/rbx_chan_rst.v
../../rtl/units/rbx_tcd_out.v
../../rtl/include/rbx_defs.vh
../../rtl/include/rbx_tcd_regs.vh
rbx_chan_rst_props.sv
rbx_tcd_hold_props.sv
fv_tcd_out_hold.sv
