# rbx_xnco against its copy with mutant M10 applied, run by dv/mutants/equiv/run.sh

[gold]
read -incdir gold/include
read -sv gold/common/rbx_mul.v gold/common/rbx_divu.v gold/common/rbx_cfg_active.v gold/units/rbx_xnco_ratio.v gold/units/rbx_xnco.v
prep -top rbx_xnco

[gate]
read -incdir gate/include
read -sv gate/common/rbx_mul.v gate/common/rbx_divu.v gate/common/rbx_cfg_active.v gate/units/rbx_xnco_ratio.v gate/units/rbx_xnco.v
prep -top rbx_xnco

[strategy sat]
use sat
depth 5
