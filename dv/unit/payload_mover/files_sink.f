+incdir+rtl/include
rtl/aln_pkg.sv
rtl/aln_mover_pkg.sv
rtl/common/aln_fifo.sv
rtl/common/aln_ram_1r1w.sv
rtl/aln_mover_sink_log.sv
rtl/aln_mover_sink_write.sv
rtl/aln_mover_sink_track.sv
rtl/aln_mover_sink.sv
dv/unit/payload_mover/tb_aln_mover_sink.sv
