// tb.f : transmit path inside its word harness
../../../../rtl/nt_pkg.sv
../../../../rtl/nt_prbs_pkg.sv
../../../../rtl/nt_tx_prbs.sv
../../../../rtl/nt_tx_precode.sv
../../../../rtl/nt_tx_fir.sv
../../../../rtl/nt_tx.sv
../../../formal/tx/nt_tx_words_fv.sv
