+incdir+rtl/include
rtl/units/rbx_cpll_seq.v
dv/formal/rbx_cpll_seq_props.sv
dv/formal/fv_cpll_seq.sv
dv/formal/tb_cpll_seq_props.sv
