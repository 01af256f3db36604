# =============================================================================
# nt_commit.sby : commits applied once and whole, rate change included
# =============================================================================

[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang nt_pkg.sv nt_regs_pkg.sv nt_preset_pkg.sv nt_regs_bank.sv nt_regs_rate.sv nt_commit_fv.sv --top nt_commit_fv
prep -top nt_commit_fv

[files]
rtl/nt_pkg.sv
rtl/nt_regs_pkg.sv
rtl/nt_preset_pkg.sv
rtl/nt_regs_bank.sv
rtl/nt_regs_rate.sv
dv/formal/regs/nt_commit_fv.sv
