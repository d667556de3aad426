# Proof of the reference selection rule by induction, with free locks, policy words, commits and reloads
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top fv_refsel rbx_cfg_active.v rbx_refsel.v rbx_refsel_props.sv fv_refsel.sv
prep -top fv_refsel

[files]
../../rtl/common/rbx_cfg_active.v
../../rtl/units/rbx_refsel.v
../../rtl/include/rbx_ref_regs.vh
rbx_refsel_props.sv
fv_refsel.sv
