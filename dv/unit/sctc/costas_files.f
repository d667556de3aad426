+incdir+rtl/include
rtl/common/rbx_mul.v
rtl/units/rbx_sctc_costas.v
dv/unit/sctc/tb_sctc_costas.sv
