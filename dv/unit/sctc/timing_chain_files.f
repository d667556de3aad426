+incdir+rtl/include
rtl/common/rbx_mul.v
rtl/units/rbx_sctc_farrow.v
rtl/units/rbx_sctc_srrc_rom.v
rtl/units/rbx_sctc_mf.v
rtl/units/rbx_sctc_gardner.v
rtl/units/rbx_sctc_timing.v
dv/chk/rbx_sctc_farrow_chk.sv
dv/chk/rbx_sctc_timing_chk.sv
dv/unit/sctc/tb_sctc_timing_chain.sv
