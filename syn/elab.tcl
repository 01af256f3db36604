# =============================================================================
# elab.tcl : structural checks of the whole design
# =============================================================================

yosys -import

read_slang -F rtl/nt_top.f --top nt_top
hierarchy -check -top nt_top
proc
flatten
opt_clean

# Latches are never intended in this design
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr

# Combinational loops, undriven and multiply driven nets
check -assert
