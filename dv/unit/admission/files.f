+incdir+rtl/include
rtl/aln_pkg.sv
rtl/common/aln_fifo.sv
rtl/common/aln_ram_1r1w.sv
rtl/aln_admission_check.sv
rtl/aln_admission_arb.sv
rtl/aln_admission.sv
dv/unit/admission/aln_admission_props.sv
dv/unit/admission/tb_admission.sv
