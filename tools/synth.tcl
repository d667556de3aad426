# gatesyn script: one build at the IHP SG13G2 slow corner, with area by unit and the worst paths
#
# gatesyn tools/synth.tcl TOP BUILD FILELIST SDC OUTDIR UNITS MACROS THREADS CHANNELS
# UNITS are the module names that stay apart so that their area is reported alone, and MACROS the
# SRAM macros of the RAM wrapper, which stay black boxes timed by their Liberty.

if {[llength $argv] != 9} {
  error "usage: gatesyn tools/synth.tcl TOP BUILD FILELIST SDC OUTDIR UNITS MACROS THREADS CHANNELS"
}
lassign $argv top build filelist sdc out units macros threads channels
file mkdir $out

set ref $::env(PDK_ROOT)/ihp-sg13g2/libs.ref
set cell_lib $ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib

# file lists: sources, -f and +incdir+ lines
proc read_list {path} {
  global sources includes
  set fh [open $path r]
  foreach line [split [read $fh] "\n"] {
    set line [string trim [regsub {//.*$} $line ""]]
    if {$line eq ""} continue
    if {[regexp {^-f\s+(\S+)$} $line -> inner]} {
      read_list $inner
    } elseif {[regexp {^\+incdir\+(.+)$} $line -> dir]} {
      lappend includes [string trimright $dir +]
    } elseif {[string index $line 0] in {- +}} {
      close $fh
      error "$path: option not understood: $line"
    } else {
      lappend sources $line
    }
  }
  close $fh
}
set sources {}
set includes {}
read_list $filelist

# libraries: cells first, macros after them
read_liberty $cell_lib
foreach macro $macros {
  read_liberty $ref/sg13g2_sram/lib/${macro}_slow_1p08V_125C.lib
}
read_lef -tech $ref/sg13g2_stdcell/lef/sg13g2_tech.lef
read_lef $ref/sg13g2_stdcell/lef/sg13g2_stdcell.lef
foreach macro $macros {
  read_lef $ref/sg13g2_sram/lef/${macro}.lef
}

# design
set rtl_options [list -top $top -parameter BUILD=$build -parameter CHANNELS=$channels -language 1364-2005]
foreach dir [lsort -unique $includes] {
  lappend rtl_options -include $dir
}
read_rtl {*}$rtl_options {*}$sources

# A unit named outright must be in the design, but a pattern that fits nothing only warns. Each name
# becomes a pattern on its last letter, so that a unit that one build leaves out is passed over.
set kept {}
foreach unit $units {
  lappend kept "[string range $unit 0 end-1]?"
}
set_keep_hierarchy {*}$kept
set_design_rules -same_polarity
set_thread_count $threads

read_sdc -read_dir [file dirname $sdc] $sdc
synthesize -effort high

# results
write_netlist $out/$top.v
report_results > $out/results.txt
report_cell_usage > $out/cells.txt
report_design_area > $out/area.txt
report_checks -path_count 40 -format end > $out/endpoints.txt
report_checks -path_count 100000 -slack_max 0 -format end > $out/failing.txt
report_checks -path_count 5 > $out/paths.txt
report_estimate -path_count 4 > $out/estimate.txt
report_worst_slack -max -digits 3 > $out/worst_slack.txt
report_check_types > $out/design_rules.txt
report_memories > $out/memories.txt
report_self_check > $out/self_check.txt

# The worst path into each failing register group (a register name without its bit index), or port,
# cell by cell, so that the summary can count its levels and fan-out.
proc group_of {pin} {
  regsub {/[A-Za-z0-9_]+$} $pin {} name
  regsub {\$_.*$} $name {} name
  regsub -all {\[[0-9]+\]} $name {} name
  return $name
}
set fh [open $out/failing.txt r]
set failing [split [read $fh] "\n"]
close $fh
set worst_pins [dict create]
foreach line $failing {
  if {[regexp {^Endpoint (\S+), slack (\S+), from } $line -> pin slack]} {
    set group [group_of $pin]
    if {![dict exists $worst_pins $group] || $slack < [lindex [dict get $worst_pins $group] 1]} {
      dict set worst_pins $group [list $pin $slack]
    }
  }
}
set pins {}
set ports {}
dict for {group entry} $worst_pins {
  set pin [lindex $entry 0]
  if {[string first / $pin] < 0} {
    lappend ports $pin
  } else {
    lappend pins $pin
  }
}
set ends {}
if {[llength $pins] > 0} {
  set ends [concat $ends [get_pins $pins]]
}
if {[llength $ports] > 0} {
  set ends [concat $ends [get_ports $ports]]
}
set fh [open $out/depth.txt w]
puts $fh "groups [dict size $worst_pins]"
close $fh
if {[llength $ends] > 0} {
  report_checks -to $ends -path_count [dict size $worst_pins] >> $out/depth.txt
}
