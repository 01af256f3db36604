// tb.f : rate controller and transmit path inside the seam harness
../../../../rtl/nt_pkg.sv
../../../../rtl/nt_prbs_pkg.sv
../../../../rtl/nt_regs_pkg.sv
../../../../rtl/nt_regs_rate.sv
../../../../rtl/nt_tx_prbs.sv
../../../../rtl/nt_tx_precode.sv
../../../../rtl/nt_tx_fir.sv
../../../../rtl/nt_tx.sv
../../../formal/regs/nt_rate_seam_fv.sv
