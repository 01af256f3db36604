// tb.f : nt_lbdfe with its serial DFE reference
../../../../rtl/nt_pkg.sv
../../../../rtl/nt_lbdfe_err.sv
../../../../rtl/nt_lbdfe_seg.sv
../../../../rtl/nt_lbdfe_select.sv
../../../../rtl/nt_lbdfe.sv
nt_lbdfe_tb.sv
