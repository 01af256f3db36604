# =============================================================================
# corners.tcl : routed nets and slack per corner of a layout
# =============================================================================

# Runs as the flow's final report hook, with the routed design and its
# parasitics loaded, or alone through the flow's run target on a finished
# layout, where it loads them itself.
source $::env(SCRIPTS_DIR)/load.tcl
set constraints [file join [file dirname [info script]] constraint.sdc]
set stage [expr {[info exists ::env(NT_STAGE)] ? $::env(NT_STAGE) : "6_final"}]
load_design $stage.odb $stage.sdc
set spef $::env(RESULTS_DIR)/$stage.spef
if {[file exists $spef]} {
  read_spef $spef
} else {
  estimate_parasitics -placement
}
# With NT_RETIME set, a layout made under other port constraints is timed
# against the constraint file as it is now
if {[info exists ::env(NT_RETIME)] && $::env(NT_RETIME) ne ""} {
  source $constraints
}
set_propagated_clock [all_clocks]

# -----------------------------------------------------------------------------
# One line per corner and check
# -----------------------------------------------------------------------------
set out [open $::env(REPORTS_DIR)/6_corners.rpt w]
puts $out "stage $stage parasitics [expr {[file exists $spef] ? "spef" : "placement"}]"
if {[info exists ::env(NT_RETIME)] && $::env(NT_RETIME) ne ""} {
  puts $out "retimed against [file tail $constraints]"
}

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

# -----------------------------------------------------------------------------
# Port hold against each corner's own neighbour figures
# -----------------------------------------------------------------------------
# The constraint file is read again for its per-corner figures, which replace
# the bound of both corners here.
source $constraints
set_propagated_clock [all_clocks]
foreach corner $::env(CORNERS) {
  set_input_delay -min $input_min($corner) -clock clk [all_inputs -no_clocks]
  set_output_delay -min $output_min($corner) -clock clk [all_outputs]
  foreach {side ports} [list input [all_inputs -no_clocks] output [all_outputs]] {
    set option [expr {$side eq "input" ? "-from" : "-to"}]
    set paths [find_timing_paths -path_delay min $option $ports -scenes $corner -sort_by_slack]
    if {[llength $paths] == 0} {
      puts $out "corner $corner $side hold none"
      continue
    }
    set path [lindex $paths 0]
    set slack [sta::format_time [$path slack] 1]
    puts $out "corner $corner $side hold $slack endpoint [get_full_name [$path pin]]"
  }
}
close $out

# Insertion delay of the tree per corner
file delete -force $::env(REPORTS_DIR)/6_clock_latency.rpt
foreach corner $::env(CORNERS) {
  report_clock_latency -scenes $corner -digits 1 >> $::env(REPORTS_DIR)/6_clock_latency.rpt
}
