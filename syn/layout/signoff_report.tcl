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

# setup and hold at both corners
foreach corner {slow fast} {
  foreach {check delay} {setup max hold min} {
    signoff_section "$check worst $corner"
    report_checks -path_delay $delay -scenes $corner -format end -group_path_count 1 -digits 3 \
      -no_line_splits >> $::signoff_file
    signoff_section "$check failing $corner"
    report_checks -path_delay $delay -scenes $corner -format end -slack_max 0 -group_path_count 100000 \
      -endpoint_path_count 1 -digits 3 -no_line_splits >> $::signoff_file
  }
}

# asynchronous pins
signoff_section "recovery removal"
report_check_types -recovery -removal -format end -digits 3 -no_line_splits >> $::signoff_file
signoff_section "recovery removal failing"
report_check_types -recovery -removal -violators -format end -digits 3 -no_line_splits >> $::signoff_file

# Worst slack of the paths given. A path that exists but has no constraint reads unconstrained, and
# none means there is no path at all (a tied output or an input that drives nothing). The search gives
# one path per group, and the worst of them is taken, so that a reset pin's data path is not hidden
# behind its recovery or removal check.
proc signoff_slack {scene delay args} {
  set ends [find_timing_paths {*}$args -scenes $scene -path_delay $delay -group_path_count 1 -endpoint_path_count 1]
  if {[llength $ends]} {
    set slacks [lmap end $ends {get_property $end slack}]
    return [format "%.3f" [tcl::mathfunc::min {*}$slacks]]
  }
  if {[llength [find_timing_paths {*}$args -scenes $scene -path_delay $delay -unconstrained -group_path_count 1]]} {
    return unconstrained
  }
  return none
}

# setup and hold at both corners, in the order setup slow, setup fast, hold slow, hold fast
proc signoff_slacks {args} {
  set slacks {}
  foreach {delay corner} {max slow max fast min slow min fast} {
    lappend slacks [signoff_slack $corner $delay {*}$args]
  }
  return [join $slacks]
}

# Reset arcs
#
# Every path through a set or clear pin that ends at a data pin or an output, as the constraints leave
# it timed. Paths that end at a set or clear pin are the recovery and removal checks above. The search
# runs once from each startpoint that reaches a set or clear pin (the reset pins and the registers
# that drive the reset nets), so that a source is never hidden behind a worse one at the same endpoint.
# A source line gives its worst slack and its timed and failing endpoints, and a unit line the same for
# the endpoints in one unit. An arc line gives a failing path with the first and the last set or clear
# pin that it passes through. A count that reaches the limit means that the list may be short, and the
# reader refuses it.
set ::reset_arc_limit 500000
set ::async_pin_list [all_registers -async_pins]
set ::async_pins {}
foreach pin $::async_pin_list {
  dict set ::async_pins [get_full_name $pin] 1
}
set ::reset_sources {}
if {[llength $::async_pin_list]} {
  set ::reset_sources [get_fanin -to $::async_pin_list -startpoints_only]
}

# slack, startpoint, first and last set or clear pin passed through, and endpoint of one path
proc reset_arc_line {end} {
  set names {}
  foreach point [get_property $end points] {
    lappend names [get_full_name [get_property $point pin]]
  }
  set first -
  set last -
  for {set i 0} {$i < [llength $names] - 1} {incr i} {
    set name [lindex $names $i]
    if {[dict exists $::async_pins $name]
        && [file dirname [lindex $names [expr {$i + 1}]]] eq [file dirname $name]} {
      if {$first eq "-"} {
        set first $name
      }
      set last $name
    }
  }
  set start [get_full_name [get_property $end startpoint]]
  return [format "%.3f %s %s %s %s" [get_property $end slack] $start $first $last [lindex $names end]]
}

# Path objects do not outlive the next search, so each is turned into its line at once.
proc reset_arc_section {check delay corner} {
  signoff_section "reset arcs $check $corner"
  set timed 0
  set worst ""
  foreach source $::reset_sources {
    set ends [find_timing_paths -from $source -through $::async_pin_list -scenes $corner \
      -path_delay $delay -group_path_count $::reset_arc_limit -endpoint_path_count 1]
    if {[llength $ends] >= $::reset_arc_limit} {
      signoff_line "limit $::reset_arc_limit reached"
    }
    set count 0
    set low ""
    set failing {}
    set units {}
    foreach end $ends {
      set endpoint [get_full_name [get_property $end endpoint]]
      if {[dict exists $::async_pins $endpoint]} {
        continue
      }
      incr count
      set slack [get_property $end slack]
      if {$low eq "" || $slack < [lindex $low 0]} {
        set low [list $slack [reset_arc_line $end]]
      }
      if {$slack < 0} {
        lappend failing [reset_arc_line $end]
      }

      # unit of the endpoint, the first instance below the top, kept or flattened
      set parts [split $endpoint /]
      if {[llength $parts] > 2} {
        set unit [lindex $parts 0]
      } elseif {[llength $parts] == 2 && [string first . [lindex $parts 0]] > 0} {
        set unit [lindex [split [lindex $parts 0] .] 0]
      } else {
        set unit (top)
      }
      if {[dict exists $units $unit]} {
        lassign [dict get $units $unit] unit_low unit_count unit_failing
      } else {
        lassign [list $slack 0 0] unit_low unit_count unit_failing
      }
      dict set units $unit [list [expr {min($unit_low, $slack)}] [incr unit_count] \
        [expr {$unit_failing + ($slack < 0)}]]
    }
    if {$count == 0} {
      continue
    }
    set name [get_full_name $source]
    signoff_line [format "source %s %.3f %d %d" $name [lindex $low 0] $count [llength $failing]]
    foreach unit [lsort [dict keys $units]] {
      lassign [dict get $units $unit] unit_low unit_count unit_failing
      signoff_line [format "unit %s %s %.3f %d %d" $name $unit $unit_low $unit_count $unit_failing]
    }
    foreach line $failing {
      signoff_line "arc $line"
    }
    incr timed $count
    if {$worst eq "" || [lindex $low 0] < [lindex $worst 0]} {
      set worst $low
    }
  }
  if {$worst ne ""} {
    signoff_line "worst [lindex $worst 1]"
  }
  signoff_line "timed $timed"
}

signoff_section "reset arcs"
signoff_line "enabled $::sta_preset_clear_arcs_enabled"
signoff_line "pins [llength $::async_pin_list]"
signoff_line "sources [llength $::reset_sources]"
foreach corner {slow fast} {
  foreach {check delay} {setup max hold min} {
    reset_arc_section $check $delay $corner
  }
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
    signoff_line "$name [signoff_slacks -from $lock_regs -to $cells]"
  }
  signoff_section "reference decision path slow"
  report_checks -path_delay max -scenes slow -from $lock_regs -to [get_cells g_rx1.u_refsel.*] \
    -fields {fanout} -digits 3 -no_line_splits >> $::signoff_file
}

# every signal port but the clock
signoff_section "ports"
foreach port [get_ports *] {
  set name [get_full_name $port]
  if {$name eq "clk"} {
    continue
  }
  set direction [get_property $port direction]
  if {$direction eq "input"} {
    signoff_line "$name in [signoff_slacks -from $port]"
  } elseif {$direction eq "output"} {
    signoff_line "$name out [signoff_slacks -to $port]"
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
