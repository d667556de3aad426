+incdir+rtl/include
rtl/common/rbx_mul.v
rtl/common/rbx_cfg_active.v
rtl/units/rbx_agc_log2_rom.v
rtl/units/rbx_agc_exp2_rom.v
rtl/units/rbx_agc_detector.v
rtl/units/rbx_agc_loop.v
rtl/units/rbx_agc_sign.v
rtl/units/rbx_agc.v
dv/unit/agc/rbx_agc_chk.sv
dv/unit/agc/tb_agc_convert.sv
