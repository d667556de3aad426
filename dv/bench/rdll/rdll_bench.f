+incdir+rtl/include
rtl/common/rbx_mul.v
rtl/common/rbx_divu.v
rtl/common/rbx_cfg_active.v
rtl/common/rbx_cordic.v
rtl/units/rbx_rdll_edge_rom.v
rtl/units/rbx_rdll_gen.v
rtl/units/rbx_rdll_corr.v
rtl/units/rbx_rdll_loop.v
rtl/units/rbx_rdll.v
rtl/units/rbx_rgen_fir_rom.v
rtl/units/rbx_rgen_hb.v
rtl/units/rbx_rgen_transp.v
rtl/units/rbx_rgen_edge_rom.v
rtl/units/rbx_rgen.v
dv/bench/rdll/tb_rdll_bench.sv
