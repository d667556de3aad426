rtl/units/rbx_rdll_edge_rom.v
rtl/units/rbx_rdll_gen.v
rtl/units/rbx_rdll_corr.v
rtl/units/rbx_rdll_loop.v
rtl/units/rbx_rdll.v
rtl/units/rbx_racq.v
