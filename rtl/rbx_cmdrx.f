-f rtl/rbx_core.f
rtl/rbx_top.v
