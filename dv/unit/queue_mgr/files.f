+incdir+rtl/include
rtl/aln_pkg.sv
rtl/common/aln_fifo.sv
rtl/common/aln_ram_1r1w.sv
rtl/aln_queue_pkg.sv
rtl/aln_queue_rsp.sv
rtl/aln_queue_decide.sv
rtl/aln_queue_mgr_watch.sv
rtl/aln_queue_mgr.sv
rtl/common/aln_onehot_index.sv
rtl/aln_order_track.sv
dv/unit/aln_unit_mem_model.sv
dv/unit/queue_mgr/tb_queue_mgr.sv
