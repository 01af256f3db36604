// tb.f : sequencer inside its progress harness
../../../../rtl/nt_pkg.sv
../../../../rtl/nt_regs_pkg.sv
../../../../rtl/nt_preset_pkg.sv
../../../../rtl/nt_seq.sv
../../../formal/seq/nt_seq_progress_fv.sv
