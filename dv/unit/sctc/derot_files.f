+incdir+rtl/include
rtl/common/rbx_mul.v
rtl/common/rbx_sincos_table.v
rtl/common/rbx_sincos.v
rtl/units/rbx_sctc_derot.v
dv/chk/rbx_sctc_derot_chk.sv
dv/unit/sctc/tb_sctc_derot.sv
