+incdir+rtl/include
+incdir+dv/unit/tcd
rtl/common/rbx_mul.v
rtl/common/rbx_divu.v
rtl/common/rbx_fifo.v
rtl/common/rbx_sincos_table.v
rtl/common/rbx_sincos.v
rtl/common/rbx_cfg_active.v
rtl/units/rbx_ddc_cic.v
rtl/units/rbx_agc_log2_rom.v
rtl/units/rbx_tcd_loop.v
rtl/units/rbx_tcd_mix.v
rtl/units/rbx_tcd_costas.v
rtl/units/rbx_tcd_dttl.v
rtl/units/rbx_tcd_lock.v
rtl/units/rbx_tcd_out.v
rtl/units/rbx_tcd.v
dv/chk/rbx_tcd_chk.sv
dv/unit/tcd/rbx_tcd_bind.sv
dv/formal/rbx_tcd_out_props.sv
dv/formal/rbx_tcd_out_bind.sv
dv/formal/rbx_tcd_hold_props.sv
dv/formal/rbx_tcd_hold_bind.sv
dv/unit/tcd/tb_tcd.sv
