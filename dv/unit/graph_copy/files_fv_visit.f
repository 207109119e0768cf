+incdir+rtl/include
rtl/aln_pkg.sv
rtl/aln_graph_pkg.sv
rtl/common/aln_onehot_index.sv
rtl/common/aln_fifo.sv
rtl/common/aln_ram_1r1w.sv
rtl/common/aln_rr_arb.sv
rtl/aln_graph_hash.sv
rtl/aln_graph_visit.sv
formal/graph_visit/fv_graph_visit.sv
formal/graph_visit/fv_graph_hash.sv
dv/unit/graph_copy/tb_fv_graph_visit.sv
