# =============================================================================
# nt_lbdfe_eq.sby : loop-break DFE meets the serial two-tap recurrence
# =============================================================================
#
# Unbounded (k-induction, depth 6) at 16 symbols with 4-symbol segments, two
# in each half, with a free rate that changes only in reset. The seed pairs
# that the property takes from the select cell are the subject of
# nt_lbdfe_seed and nt_lbdfe_seed_groups.

# The script merges equal logic of the design and the harness before the
# solver runs (abc fraiging and opt_merge). These steps keep the function of
# every net, and without them the solver stalls on the first checked word.

[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang nt_pkg.sv nt_lbdfe_err.sv nt_lbdfe_seg.sv nt_lbdfe_select.sv nt_lbdfe.sv nt_lbdfe_eq_fv.sv --top nt_lbdfe_eq_fv
prep -top nt_lbdfe_eq_fv
flatten
memory_map
opt -full
techmap
opt -fast
abc -g AND
opt -full
abc -g AND
opt -full

[files]
rtl/nt_pkg.sv
rtl/nt_lbdfe_err.sv
rtl/nt_lbdfe_seg.sv
rtl/nt_lbdfe_select.sv
rtl/nt_lbdfe.sv
dv/formal/lbdfe/nt_lbdfe_eq_fv.sv
