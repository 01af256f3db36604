// nt_rxfe.f : nt_rxfe and its submodules
nt_pkg.sv
nt_rxfe_slice.sv
nt_rxfe_sigdet.sv
nt_rxfe.sv
