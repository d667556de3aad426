# Covers of the switch induction's claims from the reset: the T14 and T12 loads and an exact step on a nonzero word after a switch, with 8-bit words and M and N below 4
[options]
mode cover
depth 60
timeout 1800

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D XNCO_RETURN -D NARROW_WORDS -D SWITCH_COVER --top fv_xnco_switch rbx_cfg_active.v rbx_cpll_nco.v rbx_refsel.v rbx_xnco.v fv_xnco_ratio.sv rbx_xnco_props.sv fv_xnco_switch.sv
prep -top fv_xnco_switch

[files]
../../../rtl/common/rbx_cfg_active.v
../../../rtl/units/rbx_cpll_nco.v
../../../rtl/units/rbx_refsel.v
../../../rtl/units/rbx_xnco.v
../../../rtl/include/rbx_defs.vh
../../../rtl/include/rbx_xnco_regs.vh
../../../rtl/include/rbx_ref_regs.vh
../fv_xnco_ratio.sv
../rbx_xnco_props.sv
../fv_xnco_switch.sv
