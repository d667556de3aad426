+incdir+rtl/include
rtl/units/rbx_sctc_krate.v
dv/unit/sctc/tb_sctc_krate.sv
