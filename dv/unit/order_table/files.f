+incdir+rtl/include
rtl/aln_pkg.sv
rtl/common/aln_fifo.sv
rtl/common/aln_rr_arb.sv
rtl/common/aln_ram_1r1w.sv
rtl/common/aln_onehot_index.sv
rtl/aln_order_wait.sv
rtl/aln_order_track.sv
rtl/aln_order_result.sv
rtl/aln_order_events.sv
rtl/aln_order_join.sv
rtl/aln_order_sched.sv
rtl/aln_order_hold.sv
rtl/aln_order_table.sv
dv/unit/order_table/aln_order_table_props.sv
dv/unit/order_table/tb_aln_order_table.sv
