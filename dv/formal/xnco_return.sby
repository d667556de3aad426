# Return of the turnaround exact flag after a commit, by induction, with the ratio unit ready within 24 clocks and commits at any clock
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D XNCO_RETURN --top fv_xnco rbx_cfg_active.v rbx_cpll_nco.v rbx_xnco.v fv_xnco_ratio.sv rbx_xnco_props.sv fv_xnco.sv
prep -top fv_xnco

[files]
../../rtl/common/rbx_cfg_active.v
../../rtl/units/rbx_cpll_nco.v
../../rtl/units/rbx_xnco.v
../../rtl/include/rbx_defs.vh
../../rtl/include/rbx_xnco_regs.vh
fv_xnco_ratio.sv
rbx_xnco_props.sv
fv_xnco.sv
