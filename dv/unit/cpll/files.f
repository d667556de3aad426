+incdir+rtl/include
rtl/common/rbx_mul.v
rtl/common/rbx_divu.v
rtl/common/rbx_sincos_table.v
rtl/common/rbx_sincos.v
rtl/common/rbx_cfg_active.v
rtl/units/rbx_cpll_nco.v
rtl/units/rbx_cpll_wipe.v
rtl/units/rbx_cpll_det.v
rtl/units/rbx_cpll_filt.v
rtl/units/rbx_cpll_lockdet.v
rtl/units/rbx_cpll_fldet.v
rtl/units/rbx_cpll_seq.v
rtl/units/rbx_cpll.v
dv/chk/rbx_cpll_chk.sv
dv/chk/rbx_cpll_trig_chk.sv
dv/unit/cpll/tb_cpll.sv
