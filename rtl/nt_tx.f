// nt_tx.f : nt_tx and its submodules
nt_pkg.sv
nt_prbs_pkg.sv
nt_tx_prbs.sv
nt_tx_precode.sv
nt_tx_fir.sv
nt_tx.sv
