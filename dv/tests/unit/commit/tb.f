// tb.f : shadow and committed banks inside the commit harness
../../../../rtl/nt_pkg.sv
../../../../rtl/nt_regs_pkg.sv
../../../../rtl/nt_preset_pkg.sv
../../../../rtl/nt_regs_bank.sv
../../../../rtl/nt_regs_rate.sv
../../../formal/regs/nt_commit_fv.sv
