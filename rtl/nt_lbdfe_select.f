// nt_lbdfe_select.f : select cell of nt_lbdfe, timed alone
nt_pkg.sv
nt_lbdfe_select.sv
