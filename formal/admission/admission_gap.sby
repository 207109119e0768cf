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

[files]
../../rtl/aln_pkg.sv
../../rtl/include/aln_assert.svh
../../rtl/aln_admission_arb.sv
aln_admission_fv.sv
