# Hand-over proof of the carrier sequencer by 2-step induction, for one configuration with a K1 pair that a commit accepts
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top fv_cpll_seq rbx_cpll_seq.v rbx_cpll_seq_props.sv fv_cpll_seq.sv
prep -top fv_cpll_seq

[files]
../../rtl/units/rbx_cpll_seq.v
../../rtl/include/rbx_cpll_regs.vh
rbx_cpll_seq_props.sv
fv_cpll_seq.sv
