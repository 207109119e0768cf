+incdir+rtl/include
rtl/aln_pkg.sv
rtl/aln_regs.sv
dv/unit/regs/tb_regs.sv
dv/unit/regs/tb_regs_wrap.sv
