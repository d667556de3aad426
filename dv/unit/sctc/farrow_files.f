+incdir+rtl/include
rtl/common/rbx_mul.v
rtl/units/rbx_sctc_farrow.v
dv/chk/rbx_sctc_farrow_chk.sv
dv/unit/sctc/tb_sctc_farrow.sv
