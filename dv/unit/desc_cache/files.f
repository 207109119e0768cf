+incdir+rtl/include
rtl/aln_pkg.sv
rtl/common/aln_fifo.sv
rtl/common/aln_ram_1p.sv
rtl/common/aln_ram_1r1w.sv
rtl/aln_desc_pkg.sv
rtl/aln_desc_miss.sv
rtl/aln_desc_miss_regs.sv
rtl/aln_desc_banks.sv
rtl/aln_desc_tags.sv
rtl/aln_desc_forward.sv
rtl/aln_desc_ops.sv
rtl/aln_desc_lookup.sv
rtl/aln_desc_cache.sv
dv/unit/desc_cache/tb_desc_cache.sv
