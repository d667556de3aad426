# Bounded run from reset of the tcd_out_hold harness over 20 clocks, long enough for a hold, a release while a bit still finishes and a second hold
[options]
mode bmc
depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top fv_tcd_out_hold rbx_fifo.v rbx_chan_rst.v rbx_tcd_out.v rbx_chan_rst_props.sv rbx_tcd_hold_props.sv fv_tcd_out_hold.sv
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
