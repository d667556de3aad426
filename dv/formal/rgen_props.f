+incdir+rtl/include
rtl/common/rbx_mul.v
rtl/common/rbx_divu.v
rtl/common/rbx_cfg_active.v
rtl/units/rbx_rdll_gen.v
rtl/units/rbx_rgen_edge_rom.v
rtl/units/rbx_rgen.v
dv/formal/rbx_rgen_props.sv
dv/formal/fv_rgen.sv
dv/formal/tb_rgen_props.sv
