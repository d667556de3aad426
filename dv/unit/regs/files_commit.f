+incdir+rtl/include
rtl/common/rbx_rst_ctrl.v
rtl/common/rbx_chan_rst.v
rtl/units/rbx_regs_group.v
rtl/common/rbx_cfg_active.v
dv/formal/rbx_commit_props.sv
dv/formal/rbx_live_props.sv
dv/formal/fv_commit.sv
dv/unit/regs/tb_commit_props.sv
