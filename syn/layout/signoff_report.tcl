# Figures of the routed block for the report reader, one section each
#
# The flow sources hooks inside a procedure, so the names shared with the procedures below are global.

set ::signoff_file $::env(REPORTS_DIR)/6_signoff.rpt
close [open $::signoff_file w]

proc signoff_section {name} {
  set fh [open $::signoff_file a]
  puts $fh "=== $name"
  close $fh
}

proc signoff_line {text} {
  set fh [open $::signoff_file a]
  puts $fh $text
  close $fh
}

# setup at the slow corner, hold at the fast corner
signoff_section "setup worst slow"
report_checks -path_delay max -scenes slow -format end -group_path_count 1 -digits 3 -no_line_splits >> $::signoff_file
signoff_section "setup failing slow"
report_checks -path_delay max -scenes slow -format end -slack_max 0 -group_path_count 100000 \
  -endpoint_path_count 1 -digits 3 -no_line_splits >> $::signoff_file
signoff_section "hold worst fast"
report_checks -path_delay min -scenes fast -format end -group_path_count 1 -digits 3 -no_line_splits >> $::signoff_file
signoff_section "hold failing fast"
report_checks -path_delay min -scenes fast -format end -slack_max 0 -group_path_count 100000 \
  -endpoint_path_count 1 -digits 3 -no_line_splits >> $::signoff_file

# asynchronous pins
signoff_section "recovery removal"
report_check_types -recovery -removal -format end -digits 3 -no_line_splits >> $::signoff_file
signoff_section "recovery removal failing"
report_check_types -recovery -removal -violators -format end -digits 3 -no_line_splits >> $::signoff_file

# Worst slack of the paths given. A path that exists but has no constraint reads unconstrained, and
# none means there is no path at all (a tied output or an input that drives nothing).
proc signoff_slack {scene delay args} {
  set ends [find_timing_paths {*}$args -scenes $scene -path_delay $delay -group_path_count 1 -endpoint_path_count 1]
  if {[llength $ends]} {
    return [format "%.3f" [get_property [lindex $ends 0] slack]]
  }
  if {[llength [find_timing_paths {*}$args -scenes $scene -path_delay $delay -unconstrained -group_path_count 1]]} {
    return unconstrained
  }
  return none
}

# Reference decision. Both channels' lock flags come from the carrier sequencer's state, and the
# selection reaches the turnaround NCO, the ranging units and its own registers in the same clock.
set lock_regs [get_cells -quiet -hierarchical */u_seq.seq_state_q*]
set decision_ends {}
foreach {name pattern} {refsel g_rx1.u_refsel.* xnco g_downlink.u_xnco/* rdll g_pn_ranging.u_rdll/*
    racq g_pn_ranging.u_racq/* rgen g_rgen.u_rgen/*} {
  set cells [get_cells -quiet $pattern]
  if {[llength $cells]} {
    lappend decision_ends $name $cells
  }
}
if {[llength [get_cells -quiet g_rx1.u_refsel.*]]} {
  signoff_section "reference decision"
  foreach {name cells} $decision_ends {
    signoff_line "$name setup [signoff_slack slow max -from $lock_regs -to $cells] hold [signoff_slack fast min -from $lock_regs -to $cells]"
  }
  signoff_section "reference decision path slow"
  report_checks -path_delay max -scenes slow -from $lock_regs -to [get_cells g_rx1.u_refsel.*] \
    -fields {fanout} -digits 3 -no_line_splits >> $::signoff_file
}

# every signal port but the clock, setup slack at the slow corner and hold slack at the fast one
signoff_section "ports"
foreach port [get_ports *] {
  set name [get_full_name $port]
  if {$name eq "clk"} {
    continue
  }
  set direction [get_property $port direction]
  if {$direction eq "input"} {
    signoff_line "$name in [signoff_slack slow max -from $port] [signoff_slack fast min -from $port]"
  } elseif {$direction eq "output"} {
    signoff_line "$name out [signoff_slack slow max -to $port] [signoff_slack fast min -to $port]"
  }
}

# floorplan and cells
# Cell area and utilization are summed here rather than taken from report_design_area, whose
# redirected output does not mix with the lines appended above.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set die [$block getDieArea]
set core [$block getCoreArea]

set cells 0
set macros 0
set physical 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master getType] eq "BLOCK"} {
    incr macros
    set cell_area [expr {$cell_area + $area}]
  } elseif {[regexp {fill|decap} [$master getName]]} {
    incr physical
  } else {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]

signoff_section "area"
signoff_line [format "die %.2f %.2f" \
  [expr {double([$die dx]) / $dbu}] [expr {double([$die dy]) / $dbu}]]
signoff_line [format "core %.2f %.2f" \
  [expr {double([$core dx]) / $dbu}] [expr {double([$core dy]) / $dbu}]]
signoff_line [format "cell_area %.0f utilization %.1f" $cell_area [expr {100.0 * $cell_area / $core_area}]]

signoff_section "instances"
signoff_line "cells $cells"
signoff_line "macros $macros"
signoff_line "fill $physical"

signoff_section "antenna"
signoff_line "violations [check_antennas]"

foreach corner {slow fast} {
  signoff_section "power $corner"
  report_power -scene $corner >> $::signoff_file
}
