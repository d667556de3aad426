# Split divider proof at reduced widths by k-induction over 16 clocks, more than a division: one bit a clock, cut after 2 bits
[options]
mode prove
depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top fv_divu -G BITS_PER_CLK=1 -G PARALLEL=0 -G SPLIT_W=2 rbx_divu.v fv_divu.sv
prep -top fv_divu

[files]
../../rtl/common/rbx_divu.v
fv_divu.sv
