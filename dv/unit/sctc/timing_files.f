+incdir+rtl/include
rtl/common/rbx_mul.v
rtl/units/rbx_sctc_timing.v
dv/chk/rbx_sctc_timing_chk.sv
dv/unit/sctc/tb_sctc_timing.sv
