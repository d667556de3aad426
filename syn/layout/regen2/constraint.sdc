# Regenerative build with two uplink channels, for the router

source [file join $::env(LAYOUT_SDC_DIR) rbx.sdc]

# Until the reset trees are built only data pins are timed. The clock tree step takes this cut back.
set_false_path -to [all_registers -async_pins]
