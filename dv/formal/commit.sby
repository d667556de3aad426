# Proof of one commit group and the live outputs of the reset control with both resets free: k-induction, or bounded at 20 clocks
[options]
mode prove
depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top fv_commit rbx_rst_ctrl.v rbx_chan_rst.v rbx_regs_group.v rbx_cfg_active.v rbx_commit_props.sv rbx_live_props.sv fv_commit.sv
prep -top fv_commit

[files]
../../rtl/common/rbx_rst_ctrl.v
../../rtl/common/rbx_chan_rst.v
../../rtl/units/rbx_regs_group.v
../../rtl/common/rbx_cfg_active.v
rbx_commit_props.sv
rbx_live_props.sv
fv_commit.sv
