# =============================================================================
# elab.tcl : structural checks of the whole design
# =============================================================================

yosys read_slang -F rtl/nt_top.f --top nt_top
yosys hierarchy -check -top nt_top
yosys proc
yosys flatten
yosys opt_clean

# Latches are never intended in this design
yosys select -assert-none {t:$dlatch t:$adlatch t:$dlatchsr t:$sr}

# Combinational loops, undriven and multiply driven nets
yosys check -assert
