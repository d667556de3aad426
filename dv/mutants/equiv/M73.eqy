# rbx_sincos against its copy with mutant M73 applied, run by dv/mutants/equiv/run.sh
# Every instance has a 20-bit phase, which M73 sends through the widening branch with an empty
# pad. The table is mapped to logic, because the sat strategy does not take memories.

[gold]
read -incdir gold/include
read -sv gold/common/rbx_mul.v gold/common/rbx_sincos_table.v gold/common/rbx_sincos.v
prep -top rbx_sincos
memory_map
opt_clean

[gate]
read -incdir gate/include
read -sv gate/common/rbx_mul.v gate/common/rbx_sincos_table.v gate/common/rbx_sincos.v
prep -top rbx_sincos
memory_map
opt_clean

[strategy sat]
use sat
depth 5
