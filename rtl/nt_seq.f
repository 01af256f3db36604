// nt_seq.f : nt_seq
nt_pkg.sv
nt_regs_pkg.sv
nt_preset_pkg.sv
nt_seq.sv
