# =============================================================================
# nt_rate_seam.sby : host words across a rate change, 4 symbols
# =============================================================================

[options]
mode prove
depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang nt_pkg.sv nt_prbs_pkg.sv nt_regs_pkg.sv nt_regs_rate.sv nt_tx_prbs.sv nt_tx_precode.sv nt_tx_fir.sv nt_tx.sv nt_rate_seam_fv.sv --top nt_rate_seam_fv
prep -top nt_rate_seam_fv

[files]
rtl/nt_pkg.sv
rtl/nt_prbs_pkg.sv
rtl/nt_regs_pkg.sv
rtl/nt_regs_rate.sv
rtl/nt_tx_prbs.sv
rtl/nt_tx_precode.sv
rtl/nt_tx_fir.sv
rtl/nt_tx.sv
dv/formal/regs/nt_rate_seam_fv.sv
