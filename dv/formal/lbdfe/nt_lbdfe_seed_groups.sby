# =============================================================================
# nt_lbdfe_seed_groups.sby : word seed carried through uneven groups
# =============================================================================
#
# Unbounded (k-induction) on the select cell alone with free sub-chains, at
# 28 symbols in 14 segments of 2, which the pre-cell places in groups of
# 4, 4, 4 and 2 as it places the 20 segments of the full size in groups of
# 6, 6, 6 and 2.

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
