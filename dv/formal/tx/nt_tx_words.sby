# =============================================================================
# nt_tx_words.sby : each host word reaches the DAC once, in order
# =============================================================================

[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang nt_pkg.sv nt_prbs_pkg.sv nt_tx_prbs.sv nt_tx_precode.sv nt_tx_fir.sv nt_tx.sv nt_tx_words_fv.sv --top nt_tx_words_fv
prep -top nt_tx_words_fv

[files]
rtl/nt_pkg.sv
rtl/nt_prbs_pkg.sv
rtl/nt_tx_prbs.sv
rtl/nt_tx_precode.sv
rtl/nt_tx_fir.sv
rtl/nt_tx.sv
dv/formal/tx/nt_tx_words_fv.sv
