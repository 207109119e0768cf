+incdir+rtl/include
rtl/aln_pkg.sv
rtl/common/aln_onehot_index.sv
rtl/aln_order_wait.sv
dv/unit/order_table/tb_order_wait.sv
