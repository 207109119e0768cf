# Depth at which a class first waits 3 and 4 grants, run by hand (sby -f)
# gap_of_four was not reached by cycle 14 and the search at cycle 15 was stopped after 19 minutes
[options]
mode cover
depth 16
vcd off

[engines]
smtbmc yices

[script]
read_slang -DALN_TINY -DSYNTHESIS -DFORMAL -DALN_FV_GAP -DALN_FV_GAP_COVER -I. aln_pkg.sv aln_admission_arb.sv aln_admission_fv.sv --top aln_admission_fv
prep -top aln_admission_fv
async2sync
dffunmap

[files]
../../../rtl/aln_pkg.sv
../../../rtl/include/aln_assert.svh
../../../rtl/aln_admission_arb.sv
../aln_admission_fv.sv
