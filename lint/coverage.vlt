`verilator_config

// Keep every tile's engine a module of its own, so that the tiles share one copy of its code
// and a top-level model compiles in minutes.
no_inline -module "aln_nma"
