+incdir+rtl/include
rtl/units/rbx_cpll_nco.v
dv/unit/cpll/tb_cpll_nco.sv
