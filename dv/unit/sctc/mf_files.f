+incdir+rtl/include
rtl/common/rbx_mul.v
rtl/units/rbx_sctc_srrc_rom.v
rtl/units/rbx_sctc_mf.v
dv/unit/sctc/tb_sctc_mf.sv
