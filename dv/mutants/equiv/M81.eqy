# rbx_tcd against its copy with mutant M81 applied, run by dv/mutants/equiv/run.sh
# At a raw floor equal to the minimum both compares pick the same value. The tables are mapped
# to logic, because the sat strategy does not take memories.

[gold]
read -incdir gold/include
read -sv gold/common/rbx_mul.v gold/common/rbx_divu.v gold/common/rbx_fifo.v gold/common/rbx_sincos_table.v gold/common/rbx_sincos.v gold/common/rbx_cfg_active.v
read -sv gold/units/rbx_ddc_cic.v gold/units/rbx_agc_log2_rom.v gold/units/rbx_tcd_loop.v gold/units/rbx_tcd_mix.v gold/units/rbx_tcd_costas.v
read -sv gold/units/rbx_tcd_dttl.v gold/units/rbx_tcd_lock.v gold/units/rbx_tcd_out.v gold/units/rbx_tcd.v
prep -top rbx_tcd
memory_map
opt_clean

[gate]
read -incdir gate/include
read -sv gate/common/rbx_mul.v gate/common/rbx_divu.v gate/common/rbx_fifo.v gate/common/rbx_sincos_table.v gate/common/rbx_sincos.v gate/common/rbx_cfg_active.v
read -sv gate/units/rbx_ddc_cic.v gate/units/rbx_agc_log2_rom.v gate/units/rbx_tcd_loop.v gate/units/rbx_tcd_mix.v gate/units/rbx_tcd_costas.v
read -sv gate/units/rbx_tcd_dttl.v gate/units/rbx_tcd_lock.v gate/units/rbx_tcd_out.v gate/units/rbx_tcd.v
prep -top rbx_tcd
memory_map
opt_clean

[strategy sat]
use sat
depth 5
