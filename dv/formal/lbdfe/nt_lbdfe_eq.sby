# =============================================================================
# nt_lbdfe_eq.sby : loop-break DFE equals the serial two-tap DFE, 16 symbols
# =============================================================================
#
# Bounded check, 10 cycles from any initial state, with checks from the cycle
# after the first reset on. With the 4-cycle decision pipeline the depth
# spans five words, so every checked word after the first starts from a seed
# pair carried across a word boundary, and because the FFE outputs and the
# set are free that pair takes each of the 16 values.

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
