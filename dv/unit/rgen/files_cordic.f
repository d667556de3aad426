+incdir+rtl/include
rtl/common/rbx_cordic.v
dv/chk/rbx_cordic_chk.sv
dv/unit/rgen/tb_cordic_random.sv
