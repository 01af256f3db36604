# =============================================================================
# corners.tcl : worst setup and hold slack per corner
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
