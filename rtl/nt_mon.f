// nt_mon.f : nt_mon and its submodules
nt_pkg.sv
nt_mon_lfsr.sv
nt_mon_chk.sv
nt_mon.sv
