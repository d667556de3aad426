+incdir+rtl/include
rtl/common/rbx_sync.v
rtl/common/rbx_cfg_active.v
rtl/units/rbx_meas.v
dv/chk/rbx_meas_chk.sv
dv/unit/meas/tb_meas.sv
