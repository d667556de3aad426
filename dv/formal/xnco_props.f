+incdir+rtl/include
rtl/common/rbx_mul.v
rtl/common/rbx_divu.v
rtl/common/rbx_cfg_active.v
rtl/units/rbx_cpll_nco.v
rtl/units/rbx_xnco_ratio.v
rtl/units/rbx_xnco.v
dv/formal/rbx_xnco_props.sv
dv/formal/fv_xnco.sv
dv/formal/tb_xnco_props.sv
