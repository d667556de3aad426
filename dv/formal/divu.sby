# Divider proof at reduced widths by k-induction over 6 clocks: quotient and remainder of the latest start
[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top fv_divu rbx_divu.v fv_divu.sv
prep -top fv_divu

[files]
../../rtl/common/rbx_divu.v
fv_divu.sv
