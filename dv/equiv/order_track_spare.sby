# The completion tracker's last slot is never taken under the rules of aln_order_track_env.
# Run from this folder: sby -f order_track_spare.sby -d ../../build/equiv/spare_TASK TASK
[tasks]
tiny
small
large

[options]
mode prove

[engines]
abc pdr

[script]
tiny: read_slang -DALN_TINY -DSYNTHESIS -DFORMAL -I. aln_pkg.sv aln_fifo.sv aln_ram_1r1w.sv aln_order_track.sv aln_order_track_env.sv aln_order_track_spare_fv.sv --top aln_order_track_spare_fv
small: read_slang -DALN_SMALL -DSYNTHESIS -DFORMAL -I. aln_pkg.sv aln_fifo.sv aln_ram_1r1w.sv aln_order_track.sv aln_order_track_env.sv aln_order_track_spare_fv.sv --top aln_order_track_spare_fv
large: read_slang -DSYNTHESIS -DFORMAL -I. aln_pkg.sv aln_fifo.sv aln_ram_1r1w.sv aln_order_track.sv aln_order_track_env.sv aln_order_track_spare_fv.sv --top aln_order_track_spare_fv
prep -top aln_order_track_spare_fv
async2sync
dffunmap

[files]
../../rtl/aln_pkg.sv
../../rtl/include/aln_assert.svh
../../rtl/common/aln_fifo.sv
../../rtl/common/aln_ram_1r1w.sv
../../rtl/aln_order_track.sv
aln_order_track_env.sv
aln_order_track_spare_fv.sv
