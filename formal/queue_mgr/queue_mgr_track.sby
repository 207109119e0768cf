# Ring with the completion tracker model
[tasks]
bmc

[options]
bmc: mode bmc
bmc: depth 17

[engines]
bmc: smtbmc bitwuzla

[script]
read_slang -DALN_TINY -DFV_TRACK -DSYNTHESIS -DFORMAL -I. aln_pkg.sv aln_fifo.sv aln_ram_1r1w.sv aln_queue_pkg.sv aln_queue_rsp.sv aln_queue_decide.sv aln_queue_mgr_watch.sv aln_queue_mgr.sv fv_queue_mgr.sv --top fv_queue_mgr
prep -top fv_queue_mgr
async2sync
dffunmap

[files]
../../rtl/aln_pkg.sv
../../rtl/include/aln_assert.svh
../../rtl/common/aln_fifo.sv
../../rtl/common/aln_ram_1r1w.sv
../../rtl/aln_queue_pkg.sv
../../rtl/aln_queue_rsp.sv
../../rtl/aln_queue_decide.sv
../../rtl/aln_queue_mgr_watch.sv
../../rtl/aln_queue_mgr.sv
fv_queue_mgr.sv
