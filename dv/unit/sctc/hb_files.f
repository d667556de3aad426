+incdir+rtl/include
rtl/common/rbx_mul.v
rtl/units/rbx_ddc_hb_rom.v
rtl/units/rbx_sctc_hbcascade.v
dv/chk/rbx_sctc_hb_chk.sv
dv/unit/sctc/tb_sctc_hb.sv
