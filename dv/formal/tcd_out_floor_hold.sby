# Proof of the serial floors behind the channel reset flop by k-induction over 24 clocks, with a free channel reset bit and EN set
[options]
mode prove
depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D FLOOR_HOLD --top fv_tcd_out_floor rbx_fifo.v rbx_chan_rst.v rbx_tcd_out.v rbx_tcd_out_floor_props.sv fv_tcd_out_floor.sv
prep -top fv_tcd_out_floor

[files]
../../rtl/common/rbx_fifo.v
../../rtl/common/rbx_chan_rst.v
../../rtl/units/rbx_tcd_out.v
../../rtl/include/rbx_defs.vh
../../rtl/include/rbx_tcd_regs.vh
rbx_tcd_out_floor_props.sv
fv_tcd_out_floor.sv
