-f rtl/aln_files.f
