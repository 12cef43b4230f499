# =============================================================================
# synth.tcl : gatesyn run of one unit at one size
# =============================================================================
#
# gatesyn tools/synth.tcl TOP PARAMS OUTDIR SDC FILELIST THREADS BOXES LIBS..
# PARAMS is a comma-separated list of NAME=VALUE and BOXES one of module
# names left as black boxes, each '-' for none.

lassign $argv top params outdir sdc filelist threads boxes
set libs [lrange $argv 7 end]

# -----------------------------------------------------------------------------
# File list, -F nested, paths from the list's folder
# -----------------------------------------------------------------------------
proc read_list {path} {
  set dir [file dirname $path]
  set files {}
  set chan [open $path r]
  foreach line [split [read $chan] "\n"] {
    set line [string trim [regsub {//.*$} $line ""]]
    if {$line eq ""} { continue }
    if {[string match "-F *" $line]} {
      lappend files {*}[read_list [file join $dir [string trim [string range $line 3 end]]]]
    } else {
      lappend files [file join $dir $line]
    }
  }
  close $chan
  return $files
}
set sources [read_list $filelist]

# -----------------------------------------------------------------------------
# Libraries, macros last
# -----------------------------------------------------------------------------
set macros {}
foreach lib $libs {
  if {[string match "*.lef" $lib]} {
    read_lef $lib
  } else {
    read_liberty $lib
    if {[regexp {(fake(ram|regfile)[0-9_x]+)\.lib$} [file tail $lib] -> name]} {
      lappend macros $name
    }
  }
}

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
set_thread_count $threads
set read_args [list -top $top]
if {$params ne "-"} {
  foreach assignment [split $params ","] {
    lappend read_args -parameter $assignment
  }
}
foreach macro $macros {
  lappend read_args -blackbox $macro
}
if {$boxes ne "-"} {
  foreach box [split $boxes ","] {
    lappend read_args -blackbox $box
  }
}
read_rtl {*}$read_args {*}$sources
set_design_rules -same_polarity
read_sdc $sdc

set effort medium
if {[info exists env(GSV_SYN_EFFORT)]} { set effort $env(GSV_SYN_EFFORT) }
synthesize -effort $effort

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
file mkdir $outdir
write_netlist $outdir/netlist.v
report_results                               > $outdir/results.rpt
report_design_area                           > $outdir/area.rpt
report_cell_usage                            > $outdir/cells.rpt
report_memories                              > $outdir/memories.rpt
report_worst_slack -max -as_given            > $outdir/slack.rpt
report_checks -path_count 5 -as_given        > $outdir/paths.rpt
report_estimate -path_count 4                > $outdir/estimate.rpt

set macro_cells {}
foreach cell [get_cells -quiet *] {
  if {[lsearch -exact $macros [get_property $cell ref_name]] >= 0} { lappend macro_cells $cell }
}
set chan [open $outdir/macros.rpt w]
puts $chan "macros [llength $macro_cells]"
foreach cell $macro_cells {
  puts $chan "[get_full_name $cell] [get_property $cell ref_name]"
}
close $chan

set chan [open $outdir/boxes.rpt w]
if {$boxes ne "-"} {
  set counts [dict create]
  foreach box [split $boxes ","] { dict set counts $box 0 }
  foreach cell [get_cells -quiet *] {
    set ref [get_property $cell ref_name]
    regsub {(__[0-9a-f]+|\$.*)$} $ref "" ref
    if {[dict exists $counts $ref]} { dict incr counts $ref }
  }
  dict for {box count} $counts { puts $chan "$box $count" }
}
close $chan
