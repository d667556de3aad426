+incdir+rtl/include
+incdir+dv/tests/cases
rtl/common/rbx_mul.v
rtl/common/rbx_divu.v
rtl/common/rbx_sincos_table.v
rtl/common/rbx_sincos.v
rtl/common/rbx_fifo.v
rtl/common/rbx_cfg_active.v
rtl/units/rbx_cpll_wipe.v
rtl/units/rbx_cpll_det.v
rtl/units/rbx_cpll_filt.v
rtl/units/rbx_cpll_nco.v
rtl/units/rbx_cpll_lockdet.v
rtl/units/rbx_cpll_fldet.v
rtl/units/rbx_cpll_seq.v
rtl/units/rbx_cpll.v
rtl/units/rbx_ddc_cic.v
rtl/units/rbx_agc_log2_rom.v
rtl/units/rbx_tcd_loop.v
rtl/units/rbx_tcd_mix.v
rtl/units/rbx_tcd_costas.v
rtl/units/rbx_tcd_dttl.v
rtl/units/rbx_tcd_lock.v
rtl/units/rbx_tcd_out.v
rtl/units/rbx_tcd.v
dv/chk/rbx_tcd_chk.sv
dv/unit/tcd/rbx_tcd_bind.sv
dv/tb/rbx_uplink_gen.sv
dv/bench/tcd/tcd_bench_frontend.sv
dv/bench/tcd/tcd_bench_group.sv
dv/bench/tcd/tcd_ideal_bpsk.sv
dv/bench/tcd/tb_tcd_bench.sv
