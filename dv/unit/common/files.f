+incdir+rtl/include
rtl/common/aln_rst_sync.sv
rtl/common/aln_fifo.sv
rtl/common/aln_rr_arb.sv
rtl/common/aln_rr_tree_arb.sv
rtl/common/aln_wrr_arb.sv
rtl/common/aln_ram_1p.sv
rtl/common/aln_ram_1r1w.sv
rtl/common/aln_onehot_index.sv
dv/unit/common/tb_aln_fifo.sv
dv/unit/common/tb_aln_rr_arb.sv
dv/unit/common/tb_aln_rr_tree_arb.sv
dv/unit/common/tb_aln_wrr_arb.sv
dv/unit/common/tb_aln_ram_1p.sv
dv/unit/common/tb_aln_ram_1r1w.sv
dv/unit/common/tb_aln_rst_sync.sv
dv/unit/common/tb_aln_onehot_index.sv
