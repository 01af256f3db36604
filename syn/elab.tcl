# =============================================================================
# elab.tcl : structural checks of the whole design
# =============================================================================

# The flattened check runs at the 32-symbol size, because the same RTL at full
# size takes Yosys over a quarter of an hour. The full size is then checked
# module by module.
foreach size {32 160} {
  yosys design -reset
  yosys read_slang -F rtl/nt_top.f --top nt_top -G N_SYM=$size
  yosys hierarchy -check -top nt_top
  yosys proc
  if {$size == 32} {
    yosys flatten
  }
  yosys opt_clean

  # Latches are never intended in this design
  yosys select -assert-none {t:$dlatch t:$adlatch t:$dlatchsr t:$sr}

  # Combinational loops, undriven and multiply driven nets
  yosys check -assert
}
