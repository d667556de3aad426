+incdir+rtl/include
rtl/common/rbx_cfg_active.v
rtl/units/rbx_refsel.v
dv/unit/refsel/tb_refsel_rules.sv
dv/formal/rbx_refsel_props.sv
dv/formal/rbx_refsel_bind.sv
