# =============================================================================
# config.mk : OpenROAD flow configuration for one unit on ASAP7
# =============================================================================

export PLATFORM            = asap7
export DESIGN_NAME         = $(NT_UNIT)
export DESIGN_NICKNAME     = $(NT_UNIT)$(NT_TAG)
export VERILOG_FILES       = $(shell sed -e 's#//.*##' -e '/^\s*$$/d' -e 's#^#$(NT_ROOT)/rtl/#' $(NT_ROOT)/rtl/$(NT_UNIT).f)
export VERILOG_TOP_PARAMS  = $(NT_PARAMS)
export SDC_FILE            = $(NT_ROOT)/syn/pnr/constraint.sdc

export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc
export ADDER_MAP_FILE      =
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Units with more ports than their cells' die edge holds at two tracks apart
# on M4 and M5 get a utilization that sizes the die for the ports, with 4 to
# 7 % of the pin slots spare.
UTILIZATION_nt_regs        = 32
UTILIZATION_nt_cdr         = 27

# The 4-symbol phase group of nt_ffe is a dense multiplier array whose
# detailed routing does not converge at 45 %, so its die is sized for routing.
UTILIZATION_nt_ffe_4       = 30
PLACE_DENSITY_nt_ffe_4     = 0.36

# The 12-symbol form of the two-tap nt_lbdfe carries 16 sub-chains and a
# 16:1 seed mux per segment. At 45 % its detailed routing leaves thousands of
# violations after two iterations, so its die is sized for routing.
UTILIZATION_nt_lbdfe_12    = 35
PLACE_DENSITY_nt_lbdfe_12  = 0.45

# nt_regs has 5,434 ports. On M4 and M5 alone they need a die of about ten
# times its cell area, too large to route in memory, so its pins
# also use M6 and M7. That gives 1.75 times the slots per micron of edge, and
# at 32 % the die holds 5,776 slots, 6 % spare as on the one-layer die at 10 %.
IO_PLACER_H_nt_regs        = M4 M6
IO_PLACER_V_nt_regs        = M5 M7

# At 320 symbols nt_cdr has 4,624 ports, past the 3,108 slots of its die on
# M4 and M5 at 27 %, so its pins also use M6 and M7, as for nt_regs.
IO_PLACER_H_nt_cdr         = M4 M6
IO_PLACER_V_nt_cdr         = M5 M7

export CORE_UTILIZATION    = $(or $(UTILIZATION_$(DESIGN_NICKNAME)),45)
export IO_PLACER_H         = $(or $(IO_PLACER_H_$(DESIGN_NICKNAME)),M4)
export IO_PLACER_V         = $(or $(IO_PLACER_V_$(DESIGN_NICKNAME)),M5)
export PLACE_DENSITY       = $(or $(PLACE_DENSITY_$(DESIGN_NICKNAME)),0.55)
export CORE_ASPECT_RATIO   = 1
export CORE_MARGIN         = 2

# Hold is repaired to 20 ps before routing, because the routed wires of an
# output path can move its hold slack by up to 10.5 ps after the last repair.
export HOLD_SLACK_MARGIN   = 20

# Routed nets and slack per corner, for syn/pnr/report.py
export POST_FINAL_REPORT_TCL = $(NT_ROOT)/syn/pnr/corners.tcl
