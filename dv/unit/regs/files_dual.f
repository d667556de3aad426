+incdir+rtl/include
+incdir+dv/unit/regs
rtl/common/rbx_rst_ctrl.v
rtl/common/rbx_chan_rst.v
rtl/units/rbx_regs_group.v
rtl/units/rbx_regs.v
dv/chk/rbx_apb_chk.sv
dv/unit/regs/rbx_regs_chk.sv
dv/unit/regs/rbx_regs_bind.sv
dv/unit/regs/rbx_regs_stub.sv
dv/unit/regs/tb_rbx_regs.sv
dv/unit/regs/tb_rbx_regs_dual.sv
