+define+ALN_SMALL
-f rtl/aln_files.f
