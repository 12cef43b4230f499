# =============================================================================
# corners.tcl : routed wires and slack of a finished layout
# =============================================================================

# -----------------------------------------------------------------------------
# Libraries of every corner, then the layout
# -----------------------------------------------------------------------------
define_corners {*}$::env(CORNERS)
foreach corner $::env(CORNERS) {
  foreach lib $::env([string toupper $corner]_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}
read_db $::env(RESULTS_DIR)/6_final.odb
read_sdc $::env(RESULTS_DIR)/6_final.sdc
source $::env(SET_RC_TCL)
if {[file exists $::env(RESULTS_DIR)/6_final.spef]} {
  read_spef $::env(RESULTS_DIR)/6_final.spef
  puts "parasitics: extracted"
} else {
  estimate_parasitics -placement
  puts "parasitics: estimated from placement"
}

# -----------------------------------------------------------------------------
# Signal nets with two or more pins and no wire
# -----------------------------------------------------------------------------
set block [ord::get_db_block]
set signal_nets 0
set open_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} { continue }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} { continue }
  incr signal_nets
  if {[$net getWire] eq "NULL"} { incr open_nets }
}
puts "signal nets: $signal_nets"
puts "nets without wire: $open_nets"

# -----------------------------------------------------------------------------
# Clock arrival at the registers at each corner
# -----------------------------------------------------------------------------
foreach corner $::env(CORNERS) {
  puts "-- clock latency $corner"
  report_clock_latency -clock i_clk -corner $corner
}

# -----------------------------------------------------------------------------
# Worst setup and hold path at each corner
# -----------------------------------------------------------------------------
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    puts "== $check $corner"
    report_checks -path_delay $delay -corner $corner -group_path_count 1 -format full_clock
  }
}
