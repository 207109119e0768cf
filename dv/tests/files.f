-f dv/tb/files.f
dv/tests/tb_top3.sv
