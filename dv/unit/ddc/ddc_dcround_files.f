+incdir+rtl/include
rtl/common/rbx_mul.v
rtl/common/rbx_cfg_active.v
rtl/common/rbx_strobe.v
rtl/units/rbx_ddc_hb_rom.v
rtl/units/rbx_ddc_hb.v
rtl/units/rbx_ddc_cic.v
rtl/units/rbx_ddc.v
dv/unit/ddc/rbx_ddc_chk.sv
dv/unit/ddc/tb_ddc_dcround.sv
