+incdir+rtl/include
rtl/aln_pkg.sv
rtl/common/aln_fifo.sv
rtl/common/aln_ram_1r1w.sv
rtl/common/aln_rr_arb.sv
rtl/common/aln_onehot_index.sv
rtl/common/aln_wrr_arb.sv
rtl/common/aln_lowest_free.sv
rtl/aln_mem_pkg.sv
rtl/aln_mem_tables.sv
rtl/aln_mem_slots.sv
rtl/aln_mem_issue.sv
rtl/aln_mem_port.sv
dv/unit/mem_port/tb_aln_mem_port.sv
