+incdir+rtl/include
rtl/aln_pkg.sv
rtl/aln_graph_pkg.sv
rtl/common/aln_fifo.sv
rtl/common/aln_ram_1r1w.sv
rtl/common/aln_rr_arb.sv
rtl/common/aln_onehot_index.sv
rtl/aln_graph_layout.sv
rtl/aln_graph_hash.sv
rtl/aln_graph_visit.sv
rtl/aln_graph_list.sv
rtl/aln_graph_pack.sv
rtl/aln_graph_port.sv
rtl/aln_graph_body.sv
rtl/aln_graph_head.sv
rtl/aln_graph_type.sv
rtl/aln_graph_control.sv
rtl/aln_graph_walk.sv
rtl/aln_graph_copy.sv
dv/unit/graph_copy/tb_graph_copy.sv
