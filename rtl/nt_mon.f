// nt_mon.f : nt_mon and its submodules
nt_pkg.sv
nt_prbs_pkg.sv
nt_regs_pkg.sv
nt_mon_lfsr.sv
nt_mon_chk.sv
nt_mon_mse.sv
nt_mon_snr.sv
nt_mon_burst.sv
nt_mon_eye.sv
nt_mon.sv
