-f rtl/aln_files.f
dv/tb/aln_tb_pkg.sv
dv/tb/aln_core_if.sv
dv/tb/aln_core_pkg.sv
+incdir+dv/tests
dv/tests/aln_tests_pkg.sv
dv/tb/aln_irq_model.sv
dv/tests/aln_notify_tests_pkg.sv
dv/tests/aln_error_tests_pkg.sv
dv/tests/aln_cover_tests_pkg.sv
dv/tests/aln_cache_tests_pkg.sv
dv/tests/aln_review_tests_pkg.sv
dv/tests/aln_closure_queue_tests_pkg.sv
dv/tests/aln_closure_core_tests_pkg.sv
dv/tests/aln_retime_tests_pkg.sv
dv/tests/aln_completion_tests_pkg.sv
dv/tests/aln_retry_order_tests_pkg.sv
dv/tests/aln_port_tests_pkg.sv
dv/tb/aln_axi_mem_model.sv
dv/tb/aln_l2_model.sv
dv/tb/aln_mesh_model.sv
dv/tb/aln_tile_array.sv
dv/tb/tb_top.sv
dv/tb/tb_hot.sv
