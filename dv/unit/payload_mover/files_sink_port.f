+incdir+rtl/include
rtl/aln_pkg.sv
rtl/aln_mover_pkg.sv
rtl/common/aln_fifo.sv
rtl/common/aln_ram_1r1w.sv
rtl/aln_mover_sink_log.sv
rtl/aln_mover_sink_write.sv
rtl/aln_mover_sink_track.sv
rtl/aln_mover_sink.sv
rtl/common/aln_rr_arb.sv
rtl/common/aln_wrr_arb.sv
rtl/common/aln_onehot_index.sv
rtl/common/aln_lowest_free.sv
rtl/aln_mem_pkg.sv
rtl/aln_mem_tables.sv
rtl/aln_mem_slots.sv
rtl/aln_mem_issue.sv
rtl/aln_mem_port.sv
dv/unit/payload_mover/tb_aln_sink_port.sv
