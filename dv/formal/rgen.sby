# Chip regeneration proof by k-induction over 20 clocks: code NCO and regenerative turnaround with free inputs
[options]
mode prove
depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top fv_rgen rbx_mul.v rbx_divu.v rbx_cfg_active.v rbx_rdll_gen.v rbx_rgen_edge_rom.v rbx_rgen.v rbx_rgen_props.sv fv_rgen.sv
prep -top fv_rgen
# the edge table must stay constant logic, because induction starts memories in any state
memory_map -rom-only
opt_clean

[files]
../../rtl/common/rbx_mul.v
../../rtl/common/rbx_divu.v
../../rtl/common/rbx_cfg_active.v
../../rtl/units/rbx_rdll_gen.v
../../rtl/units/rbx_rgen_edge_rom.v
../../rtl/units/rbx_rgen.v
../../rtl/include/rbx_defs.vh
../../rtl/include/rbx_rgen_regs.vh
../../rtl/include/rbx_rdll_regs.vh
rbx_rgen_props.sv
fv_rgen.sv
