# =============================================================================
# nt_lbdfe_seed_groups.sby : word seed carried through uneven groups
# =============================================================================
#
# Unbounded (k-induction) on the select cell alone with free sub-chains and
# a free rate that changes only in reset, at 28 symbols in 14 segments of 2.
# The pre-cell places them in groups of 4, 4, 4 and 2, so the map chains
# inside a group and a short last group are covered, and group 1 (segments 4
# to 7) spans the boundary between the halves as group 2 does at full size.
# Each half tree has seven leaves, so odd nodes pass through.

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang nt_pkg.sv nt_lbdfe_select.sv nt_lbdfe_seed_fv.sv --top nt_lbdfe_seed_fv -G N_SYM=28 -G SEG=2
prep -top nt_lbdfe_seed_fv
flatten

[files]
rtl/nt_pkg.sv
rtl/nt_lbdfe_select.sv
dv/formal/lbdfe/nt_lbdfe_seed_fv.sv
