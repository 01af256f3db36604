// nt_lbdfe.f : nt_lbdfe and its submodules
nt_pkg.sv
nt_lbdfe_err.sv
nt_lbdfe_seg.sv
nt_lbdfe_select.sv
nt_lbdfe.sv
