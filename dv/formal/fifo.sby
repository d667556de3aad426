# Bounded proof of rbx_fifo at depth 4 over 24 clocks: the FIFO fills and drains several times
[options]
mode bmc
depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top fv_fifo rbx_fifo.v rbx_fifo_props.sv fv_fifo.sv
prep -top fv_fifo

[files]
../../rtl/common/rbx_fifo.v
rbx_fifo_props.sv
fv_fifo.sv
