+incdir+rtl/include
rtl/aln_pkg.sv
dv/tb/aln_tb_pkg.sv
dv/tb/tb_ref_model.sv
