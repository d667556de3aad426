+incdir+rtl/include
rtl/units/rbx_acq_peak.v
dv/unit/acq/tb_acq_peak.sv
