[options]
mode cover
depth 24
vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang -DALN_TINY -DFORMAL -I rtl/include rtl/aln_pkg.sv rtl/common/aln_onehot_index.sv rtl/common/aln_sync.sv rtl/common/aln_fifo.sv rtl/common/aln_ram_1r1w.sv rtl/common/aln_rr_arb.sv rtl/aln_mesh_tx.sv rtl/aln_mesh_rx_log.sv rtl/aln_mesh_rx.sv rtl/aln_mesh_adapter.sv formal/mesh_adapter/aln_mesh_adapter_formal.sv --top aln_mesh_adapter_formal
prep -top aln_mesh_adapter_formal

[files]
rtl ../../rtl
formal/mesh_adapter/aln_mesh_adapter_formal.sv aln_mesh_adapter_formal.sv
