+incdir+rtl/include
+incdir+dv/unit/rdll
rtl/common/rbx_mul.v
rtl/common/rbx_divu.v
rtl/common/rbx_cfg_active.v
rtl/units/rbx_rdll_edge_rom.v
rtl/units/rbx_rdll_gen.v
rtl/units/rbx_rdll_corr.v
rtl/units/rbx_rdll_loop.v
rtl/units/rbx_rdll.v
dv/unit/rdll/tb_rdll_track.sv
dv/unit/rdll/tb_rdll_status_words.sv
dv/chk/rbx_rdll_chk.sv
