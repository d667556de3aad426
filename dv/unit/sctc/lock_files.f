+incdir+rtl/include
rtl/common/rbx_mul.v
rtl/common/rbx_divu.v
rtl/units/rbx_agc_log2_rom.v
rtl/units/rbx_sctc_softbit.v
rtl/units/rbx_sctc_ebn0.v
rtl/units/rbx_sctc_lock.v
dv/chk/rbx_sctc_lock_chk.sv
dv/unit/sctc/tb_sctc_lock.sv
