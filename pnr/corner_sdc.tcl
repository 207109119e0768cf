# Constraints of every corner's mode, then the wire values of the platform (LAYER_PARASITICS_FILE,
# the one hook after read_sdc). Synthesis reads this file for the wire values alone, without the
# modes of pnr/corner_modes.tcl.

# The stock load reads the step's constraints into the first mode only. The hook runs in the frame
# of the load, whose sdc_file names them, and the other modes read the same file.
if {[info exists ::env(PNR_MODE_CORNERS)]} {
  set corners $::env(PNR_MODE_CORNERS)
  foreach corner [lrange $corners 1 end] {
    log_cmd read_sdc -mode $corner [file join $::env(RESULTS_DIR) $sdc_file]
  }
  set_mode [lindex $corners 0]

  # Variables held back by pnr/corner_modes.tcl
  set ::env(CORNERS) $corners
  set ::env(LIB_FILES) $::env(PNR_MODE_LIB_FILES)
}

source $::env(SET_RC_TCL)
