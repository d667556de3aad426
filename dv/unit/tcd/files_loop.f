+incdir+rtl/include
rtl/common/rbx_mul.v
rtl/common/rbx_divu.v
rtl/units/rbx_tcd_loop.v
dv/unit/tcd/tb_tcd_loop.sv
