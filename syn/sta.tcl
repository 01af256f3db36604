# =============================================================================
# sta.tcl : OpenSTA timing of a synthesized unit
# =============================================================================

set top     $::env(NT_TOP)
set out     $::env(NT_OUT)
set period  $::env(NT_PERIOD_PS)

foreach lib [split $::env(NT_LIBERTY) " "] {
  read_liberty $lib
}
# A split unit or the linked top level reads one netlist per module
set netlists [expr {[info exists ::env(NT_NETLISTS)] ? $::env(NT_NETLISTS) : "$out/netlist.v"}]
foreach netlist $netlists {
  read_verilog $netlist
}
link_design $top
source [file join [file dirname [info script]] nt.sdc]

report_checks -path_delay max -group_path_count 5 -fields {slew cap fanout} -digits 1 > $out/timing.txt
report_worst_slack -max -digits 1 > $out/wns.txt
report_tns -digits 1 >> $out/wns.txt
report_checks -path_delay max -digits 1
report_worst_slack -max -digits 1
report_tns -digits 1

# Worst path through each pin in NT_THROUGH, for paths that cross units. An
# entry of pins joined by commas is a path through each of them in turn.
if {[info exists ::env(NT_THROUGH)]} {
  file delete -force $out/through.txt
  foreach entry $::env(NT_THROUGH) {
    set through {}
    foreach pin [split $entry ","] {
      lappend through -through [get_pins $pin]
    }
    report_checks -path_delay max {*}$through -fields {fanout} -digits 1 >> $out/through.txt
  }
}

# Worst path from the reset, which the flow buffers like any other input
if {[llength [get_ports -quiet i_rst_n]] > 0} {
  report_checks -path_delay max -from [get_ports i_rst_n] -fields {fanout} -digits 1 > $out/reset.txt
}
