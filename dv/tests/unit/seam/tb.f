// tb.f : decoder inside its mode-change harness
../../../../rtl/nt_pkg.sv
../../../../rtl/nt_dec.sv
../../../formal/dec/nt_dec_seam_fv.sv
