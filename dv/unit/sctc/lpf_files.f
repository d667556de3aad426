+incdir+rtl/include
rtl/units/rbx_sctc_lpf.v
dv/unit/sctc/tb_sctc_lpf.sv
