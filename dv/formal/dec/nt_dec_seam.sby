# =============================================================================
# nt_dec_seam.sby : detector mode changes keep host words in order
# =============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang nt_pkg.sv nt_dec.sv nt_dec_seam_fv.sv --top nt_dec_seam_fv
prep -top nt_dec_seam_fv

[files]
rtl/nt_pkg.sv
rtl/nt_dec.sv
dv/formal/dec/nt_dec_seam_fv.sv
