-f rtl/rbx_core.f
-f rtl/rbx_downlink.f
rtl/rbx_top.v
