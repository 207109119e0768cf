+incdir+rtl/include
rtl/aln_pkg.sv
rtl/common/aln_onehot_index.sv
rtl/aln_mover_pkg.sv
rtl/common/aln_fifo.sv
rtl/common/aln_ram_1r1w.sv
rtl/common/aln_rr_arb.sv
rtl/common/aln_onehot_index.sv
rtl/common/aln_wrr_arb.sv
rtl/aln_mover_share.sv
rtl/aln_mover_grant.sv
rtl/aln_mover_sink_log.sv
rtl/aln_mover_sink_write.sv
rtl/aln_mover_sink_track.sv
rtl/aln_mover_sink.sv
rtl/aln_mover_pick.sv
rtl/aln_mover_stream.sv
rtl/aln_payload_mover.sv
dv/unit/payload_mover/tb_aln_payload_mover.sv
