rtl/common/rbx_mul.v
rtl/common/rbx_divu.v
dv/formal/fv_divu.sv
dv/formal/fv_mul.sv
dv/formal/tb_ratio_parts_props.sv
