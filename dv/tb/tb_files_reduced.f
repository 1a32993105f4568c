-f dv/tb/tb_files.f
dv/tb/tb_top_reduced.sv
