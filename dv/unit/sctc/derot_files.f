+incdir+rtl/include
rtl/common/rbx_mul.v
rtl/common/rbx_sincos_table.v
rtl/common/rbx_sincos.v
rtl/units/rbx_sctc_derot.v
dv/unit/sctc/tb_sctc_derot.sv
