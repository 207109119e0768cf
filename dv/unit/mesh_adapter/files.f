+incdir+rtl/include
rtl/aln_pkg.sv
rtl/common/aln_sync.sv
rtl/common/aln_fifo.sv
rtl/common/aln_ram_1r1w.sv
rtl/common/aln_rr_arb.sv
rtl/common/aln_onehot_index.sv
rtl/aln_mesh_tx.sv
rtl/aln_mesh_rx_log.sv
rtl/aln_mesh_rx.sv
rtl/aln_mesh_adapter.sv
dv/unit/mesh_adapter/aln_mesh_credit_props.sv
dv/unit/mesh_adapter/tb_aln_mesh_adapter.sv
