+incdir+rtl/include
rtl/common/rbx_mul.v
rtl/common/rbx_cfg_active.v
rtl/common/rbx_strobe.v
rtl/units/rbx_ddc_hb_rom.v
rtl/units/rbx_ddc_hb.v
rtl/units/rbx_ddc_cic.v
rtl/units/rbx_ddc.v
rtl/units/rbx_agc_log2_rom.v
rtl/units/rbx_agc_exp2_rom.v
rtl/units/rbx_agc_detector.v
rtl/units/rbx_agc_loop.v
rtl/units/rbx_agc_sign.v
rtl/units/rbx_agc.v
dv/unit/ddc/rbx_ddc_chk.sv
dv/unit/agc/rbx_agc_chk.sv
dv/unit/agc/tb_agc_ddc.sv
