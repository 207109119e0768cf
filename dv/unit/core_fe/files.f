+incdir+rtl/include
rtl/aln_pkg.sv
rtl/common/aln_fifo.sv
rtl/common/aln_ram_1r1w.sv
rtl/common/aln_rr_arb.sv
rtl/common/aln_onehot_index.sv
rtl/aln_core_fe_pkg.sv
rtl/aln_core_fe_write.sv
rtl/aln_core_fe_read.sv
rtl/aln_core_fe.sv
dv/unit/core_fe/tb_aln_core_fe.sv
