+incdir+rtl/include
rtl/common/rbx_fifo.v
rtl/common/rbx_chan_rst.v
rtl/units/rbx_tcd_out.v
dv/formal/rbx_tcd_out_props.sv
dv/formal/rbx_tcd_out_bind.sv
dv/unit/tcd/tb_tcd_out_floor.sv
