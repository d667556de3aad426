# rbx_tcd_costas against its copy with mutant M82 applied, run by dv/mutants/equiv/run.sh
# The wider one that M82 shifts only adds mask bits above the remainder's width, which the
# assignment drops.

[gold]
read -incdir gold/include
read -sv gold/common/rbx_mul.v gold/common/rbx_divu.v gold/units/rbx_tcd_loop.v gold/units/rbx_tcd_costas.v
prep -top rbx_tcd_costas
memory_map
opt_clean

[gate]
read -incdir gate/include
read -sv gate/common/rbx_mul.v gate/common/rbx_divu.v gate/units/rbx_tcd_loop.v gate/units/rbx_tcd_costas.v
prep -top rbx_tcd_costas
memory_map
opt_clean

[strategy sat]
use sat
depth 5
