# Turnaround relation and timing across a reference switch, bounded at 182 clocks, with the step checker of the xnco proof
[options]
mode bmc
depth 182
timeout 3600

[engines]
abc bmc3

[script]
read_slang -D FORMAL -D XNCO_RETURN -D NARROW_WORDS --top fv_xnco_switch rbx_cfg_active.v rbx_cpll_nco.v rbx_refsel.v rbx_xnco.v fv_xnco_ratio.sv rbx_xnco_props.sv fv_xnco_switch.sv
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
