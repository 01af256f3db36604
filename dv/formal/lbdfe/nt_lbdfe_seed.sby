# =============================================================================
# nt_lbdfe_seed.sby : word seed is the last pair of the previous word
# =============================================================================
#
# Unbounded (k-induction) on the select cell alone with free sub-chains and
# a free rate that changes only in reset, at the size of nt_lbdfe_eq (16
# symbols, 4-symbol segments, two segments in each half).

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang nt_pkg.sv nt_lbdfe_select.sv nt_lbdfe_seed_fv.sv --top nt_lbdfe_seed_fv
prep -top nt_lbdfe_seed_fv
flatten

[files]
rtl/nt_pkg.sv
rtl/nt_lbdfe_select.sv
dv/formal/lbdfe/nt_lbdfe_seed_fv.sv
