# Turnaround step relation across reference switches, by induction over one clock: two carrier NCOs, rbx_refsel and rbx_xnco with the ratio contract at any latency, full-width words
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SWITCH_STEP --top fv_xnco_switch rbx_cfg_active.v rbx_cpll_nco.v rbx_refsel.v rbx_xnco.v fv_xnco_ratio.sv rbx_xnco_props.sv fv_xnco_switch.sv
prep -top fv_xnco_switch

[files]
../../rtl/common/rbx_cfg_active.v
../../rtl/units/rbx_cpll_nco.v
../../rtl/units/rbx_refsel.v
../../rtl/units/rbx_xnco.v
../../rtl/include/rbx_defs.vh
../../rtl/include/rbx_xnco_regs.vh
../../rtl/include/rbx_ref_regs.vh
fv_xnco_ratio.sv
rbx_xnco_props.sv
fv_xnco_switch.sv
