# Multiplier proof at reduced widths by k-induction over 5 clocks: the four-stage quarter product
[options]
mode prove
depth 5

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top fv_mul rbx_mul.v fv_mul.sv
prep -top fv_mul

[files]
../../rtl/common/rbx_mul.v
fv_mul.sv
