+incdir+rtl/include
+incdir+dv/tests/cases
rtl/common/rbx_mul.v
rtl/common/rbx_divu.v
rtl/common/rbx_sincos_table.v
rtl/common/rbx_sincos.v
rtl/common/rbx_cfg_active.v
rtl/units/rbx_cpll_wipe.v
rtl/units/rbx_cpll_det.v
rtl/units/rbx_cpll_filt.v
rtl/units/rbx_cpll_nco.v
rtl/units/rbx_cpll_lockdet.v
rtl/units/rbx_cpll_fldet.v
rtl/units/rbx_cpll_seq.v
rtl/units/rbx_cpll.v
dv/tb/rbx_uplink_gen.sv
dv/bench/cpll/cpll_loop_model.sv
dv/bench/cpll/tb_cpll_bench.sv
