# rbx_divu against its copy with mutant M72 applied, run by dv/mutants/equiv/run.sh
# M72 widens the zero pad of the loaded quotient, and the assignment drops the extra bits. The
# proof runs at the default parameters, with BITS_PER_CLK set to 2 so that the pad is not empty.

[gold]
read -incdir gold/include
read -sv gold/common/rbx_divu.v
chparam -set BITS_PER_CLK 2 -set NUM_W 31 rbx_divu
prep -top rbx_divu
opt_clean

[gate]
read -incdir gate/include
read -sv gate/common/rbx_divu.v
chparam -set BITS_PER_CLK 2 -set NUM_W 31 rbx_divu
prep -top rbx_divu
opt_clean

[strategy sat]
use sat
depth 5
