+incdir+rtl/include
+incdir+dv/tb
rtl/common/rbx_mul.v
rtl/common/rbx_divu.v
rtl/common/rbx_sync.v
rtl/common/rbx_fifo.v
rtl/common/rbx_ram_sp.v
rtl/common/rbx_sincos_table.v
rtl/common/rbx_sincos.v
rtl/common/sim/rbx_sram_1p_model.v
rtl/common/sim/RM_IHPSG13_1P_256x32_c2_bm_bist.v
rtl/common/sim/RM_IHPSG13_1P_512x32_c2_bm_bist.v
rtl/common/sim/RM_IHPSG13_1P_1024x32_c2_bm_bist.v
rtl/common/sim/RM_IHPSG13_1P_2048x64_c2_bm_bist.v
rtl/common/sim/RM_IHPSG13_1P_4096x16_c3_bm_bist.v
dv/formal/rbx_fifo_props.sv
dv/unit/common/tb_sincos_error.sv
dv/unit/common/tb_sincos_sfdr.sv
dv/unit/common/tb_divu_random.sv
dv/unit/common/tb_mul_random.sv
dv/unit/common/tb_fifo_random.sv
dv/unit/common/tb_ramsp_random.sv
