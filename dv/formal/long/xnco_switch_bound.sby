# Turnaround timing across a reference switch, bounded at 116 clocks: two carrier NCOs with dumps every 64 clocks, rbx_refsel and rbx_xnco with the ratio unit's 24-clock contract
[options]
mode bmc
depth 116
timeout 3600

[engines]
abc bmc3

[script]
read_slang -D FORMAL -D XNCO_RETURN -D NARROW_WORDS -D TIMING_ONLY --top fv_xnco_switch rbx_cfg_active.v rbx_cpll_nco.v rbx_refsel.v rbx_xnco.v fv_xnco_ratio.sv fv_xnco_switch.sv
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
../fv_xnco_switch.sv
