# Covers of the floor harness from reset: a rise held by the low floor and a fall held by the high floor
[options]
mode cover
depth 40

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
