// =============================================================================
// nt_lint.vlt : Verilator lint waivers, each with its reason
// =============================================================================
`verilator_config

// Shared packages hold constants for every unit and every configuration, so
// any one build leaves some of them unread.
lint_off -rule UNUSEDPARAM -file "*/nt_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/nt_regs_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/nt_adapt_pkg.sv"

// The top level leaves the observation outputs of the units open (candidate
// bank, seam flag, word vote); they are there for unit testbenches.
lint_off -rule PINCONNECTEMPTY -file "*/nt_top.sv"
