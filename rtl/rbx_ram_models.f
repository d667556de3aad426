// Simulation models of the SRAM macros, for simulation and lint only
rtl/common/sim/rbx_sram_1p_model.v
rtl/common/sim/RM_IHPSG13_1P_256x32_c2_bm_bist.v
rtl/common/sim/RM_IHPSG13_1P_512x32_c2_bm_bist.v
rtl/common/sim/RM_IHPSG13_1P_1024x32_c2_bm_bist.v
rtl/common/sim/RM_IHPSG13_1P_2048x64_c2_bm_bist.v
rtl/common/sim/RM_IHPSG13_1P_4096x16_c3_bm_bist.v
