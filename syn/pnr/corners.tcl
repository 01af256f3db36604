# =============================================================================
# corners.tcl : routed nets and slack per corner of a layout
# =============================================================================

# Runs as the flow's final report hook, with the routed design and its
# parasitics loaded, or alone through the flow's run target on a finished
# layout, where it loads them itself.
source $::env(SCRIPTS_DIR)/load.tcl
set stage [expr {[info exists ::env(NT_STAGE)] ? $::env(NT_STAGE) : "6_final"}]
load_design $stage.odb $stage.sdc
set spef $::env(RESULTS_DIR)/$stage.spef
if {[file exists $spef]} {
  read_spef $spef
} else {
  estimate_parasitics -placement
}
set_propagated_clock [all_clocks]

# -----------------------------------------------------------------------------
# One line per corner and check
# -----------------------------------------------------------------------------
set out [open $::env(REPORTS_DIR)/6_corners.rpt w]
puts $out "stage $stage parasitics [expr {[file exists $spef] ? "spef" : "placement"}]"

# Signal nets with two or more terminals, and those with a routed wire
set nets 0
set routed 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] ne "NULL"} {
    incr routed
  }
}
puts $out "nets $nets routed $routed"
foreach corner $::env(CORNERS) {
  foreach {delay check} {max setup min hold} {
    set paths [find_timing_paths -path_delay $delay -scenes $corner -sort_by_slack]
    if {[llength $paths] == 0} {
      puts $out "corner $corner $check none"
      continue
    }
    set path [lindex $paths 0]
    set slack [sta::format_time [$path slack] 1]
    set endpoint [get_full_name [$path pin]]
    puts $out "corner $corner $check $slack endpoint $endpoint"
  }
}
close $out
