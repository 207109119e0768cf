+incdir+rtl/include
rtl/aln_pkg.sv
rtl/common/aln_fifo.sv
rtl/common/aln_ram_1r1w.sv
rtl/aln_queue_pkg.sv
rtl/aln_atomic_pkg.sv
rtl/aln_atomic_decide.sv
rtl/aln_atomic_seq.sv
dv/unit/aln_unit_mem_model.sv
dv/unit/atomic_seq/tb_atomic_seq.sv
