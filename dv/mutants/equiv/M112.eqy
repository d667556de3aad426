# rbx_agc against its copy with mutant M112 applied, run by dv/mutants/equiv/run.sh
# A rounded sample equal to OUT_MAX is passed as OUT_MAX by both compares. The tables are mapped
# to logic, because the sat strategy does not take memories.

[gold]
read -incdir gold/include
read -sv gold/common/rbx_mul.v gold/common/rbx_cfg_active.v gold/units/rbx_agc_log2_rom.v gold/units/rbx_agc_exp2_rom.v
read -sv gold/units/rbx_agc_detector.v gold/units/rbx_agc_loop.v gold/units/rbx_agc_sign.v gold/units/rbx_agc.v
prep -top rbx_agc
memory_map
opt_clean

[gate]
read -incdir gate/include
read -sv gate/common/rbx_mul.v gate/common/rbx_cfg_active.v gate/units/rbx_agc_log2_rom.v gate/units/rbx_agc_exp2_rom.v
read -sv gate/units/rbx_agc_detector.v gate/units/rbx_agc_loop.v gate/units/rbx_agc_sign.v gate/units/rbx_agc.v
prep -top rbx_agc
memory_map
opt_clean

[strategy sat]
use sat
depth 5
