# =============================================================================
# sta.tcl : OpenSTA timing of a synthesized unit
# =============================================================================

set top     $::env(NT_TOP)
set out     $::env(NT_OUT)
set period  $::env(NT_PERIOD_PS)

foreach lib [split $::env(NT_LIBERTY) " "] {
  read_liberty $lib
}
read_verilog $out/netlist.v
link_design $top
source [file join [file dirname [info script]] nt.sdc]

report_checks -path_delay max -group_path_count 5 -fields {slew cap fanout} -digits 1 > $out/timing.txt
report_worst_slack -max -digits 1 > $out/wns.txt
report_tns -digits 1 >> $out/wns.txt
report_checks -path_delay max -digits 1
report_worst_slack -max -digits 1
report_tns -digits 1
