+incdir+rtl/include
+incdir+dv/unit/rdll
rtl/common/rbx_mul.v
rtl/common/rbx_divu.v
rtl/common/rbx_cfg_active.v
rtl/common/rbx_ram_sp.v
rtl/common/sim/rbx_sram_1p_model.v
rtl/common/sim/RM_IHPSG13_1P_1024x32_c2_bm_bist.v
rtl/common/sim/RM_IHPSG13_1P_2048x64_c2_bm_bist.v
rtl/common/sim/RM_IHPSG13_1P_256x32_c2_bm_bist.v
rtl/common/sim/RM_IHPSG13_1P_4096x16_c3_bm_bist.v
rtl/common/sim/RM_IHPSG13_1P_512x32_c2_bm_bist.v
rtl/units/rbx_rdll_edge_rom.v
rtl/units/rbx_rdll_gen.v
rtl/units/rbx_rdll_corr.v
rtl/units/rbx_rdll_loop.v
rtl/units/rbx_rdll.v
rtl/units/rbx_racq.v
dv/unit/racq/tb_racq_bins.sv
dv/chk/rbx_racq_chk.sv
