// nt_top.f : full design
nt_pkg.sv
nt_regs_pkg.sv
nt_preset_pkg.sv
nt_adapt_pkg.sv
nt_ffe_pkg.sv
nt_mlse_pkg.sv
nt_regs_apb.sv
nt_regs_bank.sv
nt_regs_rate.sv
nt_regs.sv
nt_adapt_corr.sv
nt_adapt_engine.sv
nt_adapt_guard.sv
nt_adapt.sv
nt_seq.sv
nt_tx_prbs.sv
nt_tx_precode.sv
nt_tx_fir.sv
nt_tx.sv
nt_rxfe_slice.sv
nt_rxfe_sigdet.sv
nt_rxfe.sv
nt_ffe.sv
nt_lbdfe_seg.sv
nt_lbdfe_select.sv
nt_lbdfe_err.sv
nt_lbdfe.sv
nt_mlse_bm.sv
nt_mlse_compose.sv
nt_mlse_tree.sv
nt_mlse_step.sv
nt_mlse_trace.sv
nt_mlse.sv
nt_dec.sv
nt_cdr_vote.sv
nt_cdr_loop.sv
nt_cdr_slip.sv
nt_cdr_eye.sv
nt_cdr_lock.sv
nt_cdr.sv
nt_mon_lfsr.sv
nt_mon_chk.sv
nt_mon_mse.sv
nt_mon_snr.sv
nt_mon_burst.sv
nt_mon_eye.sv
nt_mon.sv
nt_top.sv
