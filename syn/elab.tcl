# =============================================================================
# elab.tcl : structural checks of the whole design
# =============================================================================

# The loop and driver check runs flattened at the 64-symbol size, because at
# full size Yosys needs over a quarter of an hour for it. The full size is
# elaborated and checked for latches.
# The per-symbol loops of the 320-symbol word pass the default unroll limit
# of the slang frontend, so the limit is raised.
foreach size {64 320} {
  yosys design -reset
  yosys read_slang -F rtl/nt_top.f --top nt_top -G N_SYM=$size --unroll-limit=100000
  yosys hierarchy -check -top nt_top
  yosys proc

  # Latches are never intended in this design
  yosys select -assert-none {t:$dlatch t:$adlatch t:$dlatchsr t:$sr}

  # Combinational loops, undriven and multiply driven nets
  if {$size == 64} {
    yosys flatten
    yosys opt_clean
    yosys check -assert
  }
}
