+incdir+rtl/include
rtl/common/rbx_cordic.v
dv/unit/rgen/tb_cordic_random.sv
