// cover.f : cover points bound into the full design
nt_top_cover.sv
nt_top_bind.sv
