// nt_regs.f : nt_regs and its submodules
nt_pkg.sv
nt_regs_pkg.sv
nt_preset_pkg.sv
nt_regs_apb.sv
nt_regs_bank.sv
nt_regs_rate.sv
nt_regs.sv
