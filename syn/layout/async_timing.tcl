# Time the asynchronous set and reset pins from the clock tree on
#
# Until placement the reset nets have no buffer trees, so the constraints cut every path to these pins.
# Here the trees are built, and the cut is taken back so that clock tree repair and every later step see
# the recovery and removal checks.
source [file join [file dirname [info script]] reset_arcs.tcl]

unset_path_exceptions -to [all_registers -async_pins]
report_check_types -recovery -removal -format end -no_line_splits > $::env(REPORTS_DIR)/4_async_pre.rpt
