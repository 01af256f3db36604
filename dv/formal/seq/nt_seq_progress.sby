# =============================================================================
# nt_seq_progress.sby : sequencer progress with timeout fields of 0 or 1
# =============================================================================

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang nt_pkg.sv nt_regs_pkg.sv nt_preset_pkg.sv nt_seq.sv nt_seq_progress_fv.sv --top nt_seq_progress_fv
prep -top nt_seq_progress_fv

[files]
rtl/nt_pkg.sv
rtl/nt_regs_pkg.sv
rtl/nt_preset_pkg.sv
rtl/nt_seq.sv
dv/formal/seq/nt_seq_progress_fv.sv
