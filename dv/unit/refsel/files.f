+incdir+rtl/include
rtl/common/rbx_cfg_active.v
rtl/units/rbx_refsel.v
dv/unit/refsel/tb_refsel_rules.sv
