-f rtl/aln_files.f
dv/tb/aln_tb_pkg.sv
dv/tb/aln_core_if.sv
dv/tb/aln_core_pkg.sv
dv/tests/aln_tests_pkg.sv
dv/tests/aln_perf_pkg.sv
dv/tb/aln_axi_mem_model.sv
dv/tb/aln_l2_model.sv
dv/tb/aln_mesh_model.sv
dv/tb/aln_tile_array.sv
dv/tb/tb_perf.sv
