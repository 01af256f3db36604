// nt_adapt.f : nt_adapt
nt_pkg.sv
nt_regs_pkg.sv
nt_adapt.sv
