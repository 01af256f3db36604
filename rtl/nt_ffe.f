// nt_ffe.f : nt_ffe
nt_pkg.sv
nt_ffe_pkg.sv
nt_ffe.sv
