# Depth of a parked entry woken and dispatched again, run by hand (sby -f)
[options]
mode cover
depth 18
vcd off

[engines]
smtbmc yices

[script]
read_slang -DALN_TINY -DSYNTHESIS -DFORMAL -DFV_WAKE_COVER -I. aln_pkg.sv aln_onehot_index.sv aln_fifo.sv aln_rr_arb.sv aln_ram_1r1w.sv aln_order_join.sv aln_order_wait.sv aln_order_track.sv aln_order_result.sv aln_order_events.sv aln_order_sched.sv aln_order_hold.sv aln_order_table.sv aln_order_table_fv.sv --top aln_order_table_fv
prep -top aln_order_table_fv
async2sync
dffunmap

[files]
../../../rtl/aln_pkg.sv
../../../rtl/include/aln_assert.svh
../../../rtl/common/aln_onehot_index.sv
../../../rtl/common/aln_fifo.sv
../../../rtl/common/aln_rr_arb.sv
../../../rtl/common/aln_ram_1r1w.sv
../../../rtl/aln_order_join.sv
../../../rtl/aln_order_wait.sv
../../../rtl/aln_order_track.sv
../../../rtl/aln_order_result.sv
../../../rtl/aln_order_events.sv
../../../rtl/aln_order_sched.sv
../../../rtl/aln_order_hold.sv
../../../rtl/aln_order_table.sv
../aln_order_table_fv.sv
