+incdir+rtl/include
+define+ALN_SMALL
rtl/aln_pkg.sv
rtl/aln_queue_pkg.sv
rtl/common/aln_ram_1r1w.sv
rtl/aln_queue_rsp.sv
dv/equiv/aln_queue_rsp_env.sv
