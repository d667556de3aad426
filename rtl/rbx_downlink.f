rtl/units/rbx_xnco_ratio.v
rtl/units/rbx_xnco.v
rtl/units/rbx_dlmod_tm.v
rtl/units/rbx_dlmod.v
rtl/units/rbx_rgen_fir_rom.v
rtl/units/rbx_rgen_hb.v
rtl/units/rbx_rgen_transp.v
rtl/units/rbx_rgen_edge_rom.v
rtl/units/rbx_rgen.v
