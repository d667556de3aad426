+incdir+rtl/include
rtl/common/rbx_mul.v
rtl/common/rbx_cfg_active.v
rtl/common/rbx_ram_sp.v
rtl/common/sim/rbx_sram_1p_model.v
rtl/common/sim/RM_IHPSG13_1P_1024x32_c2_bm_bist.v
rtl/common/sim/RM_IHPSG13_1P_2048x64_c2_bm_bist.v
rtl/common/sim/RM_IHPSG13_1P_256x32_c2_bm_bist.v
rtl/common/sim/RM_IHPSG13_1P_4096x16_c3_bm_bist.v
rtl/common/sim/RM_IHPSG13_1P_512x32_c2_bm_bist.v
rtl/units/rbx_acq_twiddle.v
rtl/units/rbx_acq_fft.v
rtl/units/rbx_acq_peak.v
rtl/units/rbx_acq.v
dv/unit/acq/rbx_acq_chk.sv
dv/unit/acq/rbx_acq_bind.sv
dv/unit/acq/tb_acq.sv
