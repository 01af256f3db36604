// nt_mlse.f : nt_mlse and its submodules
nt_pkg.sv
nt_mlse_pkg.sv
nt_mlse_bm.sv
nt_mlse_compose.sv
nt_mlse_step.sv
nt_mlse_trace.sv
nt_mlse_tree.sv
nt_mlse.sv
