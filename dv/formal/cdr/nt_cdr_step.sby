# =============================================================================
# nt_cdr_step.sby : PI code step proof at 32 symbols per word
# =============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang nt_pkg.sv nt_cdr_vote.sv nt_cdr_loop.sv nt_cdr_slip.sv nt_cdr_eye.sv nt_cdr_lock.sv nt_cdr.sv nt_cdr_step_fv.sv --top nt_cdr_step_fv
prep -top nt_cdr_step_fv

[files]
rtl/nt_pkg.sv
rtl/nt_cdr_vote.sv
rtl/nt_cdr_loop.sv
rtl/nt_cdr_slip.sv
rtl/nt_cdr_eye.sv
rtl/nt_cdr_lock.sv
rtl/nt_cdr.sv
dv/formal/cdr/nt_cdr_step_fv.sv
