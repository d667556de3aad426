# gatesyn script: netlist of one build for the layout and the equivalence check
#
# gatesyn tools/layout_synth.tcl TOP BUILD FILELIST SDC OUTDIR UNITS MACROS THREADS CHANNELS
# Same libraries, corner and kept units as tools/synth.tcl, plus the inner stages (-stages) that
# guide eqcheck, and a flat copy of the netlist for the gate-level simulation.

if {[llength $argv] != 9} {
  error "usage: gatesyn tools/layout_synth.tcl TOP BUILD FILELIST SDC OUTDIR UNITS MACROS THREADS CHANNELS"
}
lassign $argv top build filelist sdc out units macros threads channels
file mkdir $out

set ref $::env(PDK_ROOT)/ihp-sg13g2/libs.ref

# file list: sources, nested lists and include folders
proc collect {path} {
  global sources includes
  set fh [open $path r]
  set text [read $fh]
  close $fh
  foreach line [split $text "\n"] {
    set line [string trim [regsub {//.*$} $line ""]]
    if {$line eq ""} continue
    if {[regexp {^-f\s+(\S+)$} $line -> inner]} {
      collect $inner
    } elseif {[regexp {^\+incdir\+(.+)$} $line -> dir]} {
      lappend includes [string trimright $dir +]
    } elseif {[string index $line 0] in {- +}} {
      error "$path: option not understood: $line"
    } else {
      lappend sources $line
    }
  }
}
set sources {}
set includes {}
collect $filelist

read_liberty $ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
foreach macro $macros {
  read_liberty $ref/sg13g2_sram/lib/${macro}_slow_1p08V_125C.lib
}
read_lef -tech $ref/sg13g2_stdcell/lef/sg13g2_tech.lef
read_lef $ref/sg13g2_stdcell/lef/sg13g2_stdcell.lef
foreach macro $macros {
  read_lef $ref/sg13g2_sram/lef/${macro}.lef
}

set options [list -top $top -parameter BUILD=$build -parameter CHANNELS=$channels -language 1364-2005]
foreach dir [lsort -unique $includes] {
  lappend options -include $dir
}
read_rtl {*}$options {*}$sources

# units that one build leaves out only warn, as in tools/synth.tcl
set kept {}
foreach unit $units {
  lappend kept "[string range $unit 0 end-1]?"
}
set_keep_hierarchy {*}$kept
set_design_rules -same_polarity
set_thread_count $threads

read_sdc -read_dir [file dirname $sdc] $sdc
synthesize -effort high -stages $out/stages

write_netlist $out/$top.v
write_netlist -flat $out/${top}_flat.v
report_cell_usage > $out/cells.txt
report_design_area > $out/area.txt
report_memories > $out/memories.txt
report_estimate -path_count 4 > $out/estimate.txt
report_worst_slack -max -digits 3 > $out/worst_slack.txt
