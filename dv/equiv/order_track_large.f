+incdir+rtl/include
rtl/aln_pkg.sv
rtl/common/aln_fifo.sv
rtl/common/aln_ram_1r1w.sv
rtl/common/aln_onehot_index.sv
rtl/aln_order_track.sv
dv/equiv/aln_order_track_env.sv
