# rbx_rdll_corr against its copy with mutant M19 applied, run by dv/mutants/equiv/run.sh
# The replica and the Q sample of stage 5 and the multiplier up to its partial products are left
# unmatched, because the replica register differs only in the clock after reset, while the Q sample
# is still zero. The partial products need the word-level solver.

[gold]
read -incdir gold/include
read -sv gold/common/rbx_mul.v gold/units/rbx_rdll_edge_rom.v gold/units/rbx_rdll_corr.v
prep -top rbx_rdll_corr
memory_map
flatten
opt_clean

[gate]
read -incdir gate/include
read -sv gate/common/rbx_mul.v gate/units/rbx_rdll_edge_rom.v gate/units/rbx_rdll_corr.v
prep -top rbx_rdll_corr
memory_map
flatten
opt_clean

[match rbx_rdll_corr]
gold-nomatch corr_rep_s5
gold-nomatch corr_meta_s5
gold-nomatch u_corr_mul.a
gold-nomatch u_corr_mul.b
gold-nomatch u_corr_mul.mul_a_s1
gold-nomatch u_corr_mul.mul_b_s1
gold-nomatch u_corr_mul.genblk1.g_split.mul_a_lo
gold-nomatch u_corr_mul.genblk1.g_split.mul_a_hi
gold-nomatch u_corr_mul.genblk1.g_split.mul_lo_ext
gold-nomatch u_corr_mul.genblk1.g_split.mul_hi_ext

[strategy sat]
use sat
depth 5

[strategy word]
use sby
engine smtbmc bitwuzla
depth 3
pin rbx_rdll_corr.u_corr_mul.genblk1.g_split.mul_pp_lo_s2
pin rbx_rdll_corr.u_corr_mul.genblk1.g_split.mul_pp_hi_s2
