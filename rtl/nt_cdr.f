// nt_cdr.f : nt_cdr and its submodules
nt_pkg.sv
nt_cdr_eye.sv
nt_cdr_lock.sv
nt_cdr_loop.sv
nt_cdr_slip.sv
nt_cdr_vote.sv
nt_cdr.sv
