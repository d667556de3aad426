# Paths through the asynchronous set and clear arcs
#
# A register cleared by one domain's reset changes through its CLEAR-to-Q arc, and the logic behind it
# must settle before the next edge at the flops of a domain that keeps running. The timer leaves these
# arcs out by default. The flow sources this hook at the start of every stage from placement on, so
# that repair and sign-off see the paths. Hooks run inside a procedure, hence the global name.
set ::sta_preset_clear_arcs_enabled 1
