rtl/common/rbx_rst_ctrl.v
rtl/common/rbx_chan_rst.v
dv/unit/rst/tb_rst_live.sv
