# Ratchaburi-XPDR constraints for synthesis, before placement

source [file join [file dirname [info script]] rbx.sdc]

# The reset nets get their buffer trees in placement, so until then only data pins are timed.
# Recovery and removal at the asynchronous pins are checked after the clock tree is built.
set_false_path -to [all_registers -async_pins]
