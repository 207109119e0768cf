[tasks]
bmc

[options]
bmc: mode bmc
bmc: depth 32

[engines]
bmc: abc bmc3

[script]
read_slang -DALN_TINY -DSYNTHESIS -DFORMAL -I. aln_pkg.sv aln_graph_pkg.sv aln_onehot_index.sv aln_fifo.sv aln_ram_1r1w.sv aln_rr_arb.sv aln_graph_hash.sv aln_graph_visit.sv fv_graph_visit.sv --top fv_graph_visit
prep -top fv_graph_visit
async2sync
dffunmap

[files]
../../rtl/aln_pkg.sv
../../rtl/include/aln_assert.svh
../../rtl/aln_graph_pkg.sv
../../rtl/common/aln_onehot_index.sv
../../rtl/common/aln_fifo.sv
../../rtl/common/aln_ram_1r1w.sv
../../rtl/common/aln_rr_arb.sv
../../rtl/aln_graph_hash.sv
../../rtl/aln_graph_visit.sv
fv_graph_visit.sv
