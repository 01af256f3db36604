// nt_adapt.f : nt_adapt and its submodules
nt_pkg.sv
nt_regs_pkg.sv
nt_adapt_pkg.sv
nt_adapt_corr.sv
nt_adapt_engine.sv
nt_adapt_guard.sv
nt_adapt.sv
