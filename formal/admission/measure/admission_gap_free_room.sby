# The gap proof with the arbiter's room cut to a free input, run by hand (sby -f)
# It fails at cycle 15, so the gap bound depends on how room can change
[options]
mode bmc
depth 16

[engines]
smtbmc yices

[script]
read_slang -DALN_TINY -DSYNTHESIS -DFORMAL -DALN_FV_GAP -I. aln_pkg.sv aln_admission_arb.sv aln_admission_fv.sv --top aln_admission_fv
prep -top aln_admission_fv
async2sync
dffunmap
flatten
cutpoint w:u_arb.room

[files]
../../../rtl/aln_pkg.sv
../../../rtl/include/aln_assert.svh
../../../rtl/aln_admission_arb.sv
../aln_admission_fv.sv
