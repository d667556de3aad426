+incdir+rtl/include
rtl/common/rbx_mul.v
rtl/common/rbx_cfg_active.v
rtl/common/rbx_divu.v
rtl/units/rbx_cpll_nco.v
rtl/units/rbx_xnco_ratio.v
rtl/units/rbx_xnco.v
rtl/units/rbx_refsel.v
dv/chk/rbx_turnaround_chk.sv
dv/unit/xnco/tb_xnco_status.sv
