+incdir+rtl/include
rtl/aln_pkg.sv
rtl/common/aln_fifo.sv
rtl/aln_notify.sv
dv/unit/notify/tb_notify.sv
