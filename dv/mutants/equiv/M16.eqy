# rbx_cpll_wipe against its copy with mutant M16 applied, run by dv/mutants/equiv/run.sh
# The sin/cos table is mapped to logic, because the sat strategy does not take memories.

[gold]
read -incdir gold/include
read -sv gold/common/rbx_mul.v gold/common/rbx_sincos_table.v gold/common/rbx_sincos.v gold/units/rbx_cpll_wipe.v
prep -top rbx_cpll_wipe
memory_map
opt_clean

[gate]
read -incdir gate/include
read -sv gate/common/rbx_mul.v gate/common/rbx_sincos_table.v gate/common/rbx_sincos.v gate/units/rbx_cpll_wipe.v
prep -top rbx_cpll_wipe
memory_map
opt_clean

[strategy sat]
use sat
depth 5
