+incdir+rtl/include
rtl/common/rbx_mul.v
rtl/common/rbx_sincos_table.v
rtl/common/rbx_sincos.v
rtl/units/rbx_cpll_wipe.v
dv/unit/cpll/tb_cpll_wipe.sv
