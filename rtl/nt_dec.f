// nt_dec.f : nt_dec
nt_pkg.sv
nt_dec.sv
