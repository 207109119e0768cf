-f rtl/aln_large.f
syn/pair/aln_mesh_mover_pair.sv
