# Algebra of one exact turnaround clock, a combinational proof over all 40-bit words and 12-bit M and N
[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top fv_xnco_algebra fv_xnco_algebra.sv
prep -top fv_xnco_algebra

[files]
fv_xnco_algebra.sv
