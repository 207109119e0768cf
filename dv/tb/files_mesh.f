+incdir+rtl/include
rtl/aln_pkg.sv
dv/tb/aln_tb_pkg.sv
dv/tb/aln_mesh_model.sv
dv/tb/tb_mesh_model.sv
