+incdir+rtl/include
rtl/aln_pkg.sv
rtl/common/aln_fifo.sv
rtl/common/aln_rr_arb.sv
rtl/common/aln_ram_1r1w.sv
rtl/common/aln_onehot_index.sv
rtl/aln_order_sched.sv
dv/unit/order_table/tb_order_sched.sv
