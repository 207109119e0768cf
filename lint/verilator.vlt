`verilator_config

// The assertion macros disable on the asynchronous reset, which Verilator counts as a
// synchronous use of it.
lint_off -rule SYNCASYNCNET

// The package holds constants for every unit and for software, and its helper functions take
// whole addresses to pick out fields, so any one build leaves some of them unused.
lint_off -rule UNUSEDPARAM -file "*rtl/aln_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/aln_pkg.sv"
