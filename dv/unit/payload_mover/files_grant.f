+incdir+rtl/include
rtl/aln_pkg.sv
rtl/common/aln_onehot_index.sv
rtl/aln_mover_pkg.sv
rtl/common/aln_fifo.sv
rtl/common/aln_ram_1r1w.sv
rtl/common/aln_rr_arb.sv
rtl/aln_mover_share.sv
rtl/aln_mover_grant.sv
dv/unit/payload_mover/tb_aln_mover_grant.sv
