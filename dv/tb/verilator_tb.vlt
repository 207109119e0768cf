`verilator_config

// The behavioural models keep their own state in blocking variables inside clocked blocks, on
// purpose, so that one cycle's bookkeeping reads its own updates.
lint_off -rule BLKSEQ -file "dv/*"

// The backing store is one package array that the memory and L2 models of every tile write.
lint_off -rule MULTIDRIVENPROC -file "dv/*"

// Class members and package knobs are set by whichever test uses them, and the packages hold
// several classes each.
lint_off -rule UNUSEDSIGNAL -file "dv/*"
lint_off -rule UNUSEDPARAM -file "dv/*"
lint_off -rule UNDRIVEN -file "dv/*"
lint_off -rule DECLFILENAME -file "dv/*"

// Testbench arithmetic mixes int counters with address and index fields.
lint_off -rule WIDTHEXPAND -file "dv/*"

// The assertion macros disable on the asynchronous reset.
lint_off -rule SYNCASYNCNET
