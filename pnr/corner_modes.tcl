# Libraries of each corner under a timing mode of its own (PLATFORM_TCL, before the libraries)

# Settings of the platform
source $::env(PLATFORM_DIR)/liberty_suppressions.tcl

# A virtual clock that follows the clock tree has one latency in a mode, and the tree is faster at
# BC than at WC. Each corner therefore gets a mode and a scene of its own, so that the port delays
# of each corner count from that corner's own tree.
proc corner_modes_read {corners} {
  foreach corner $corners {
    set_mode $corner
  }

  set read {}
  foreach corner $corners {
    foreach library $::env(${corner}_LIB_FILES) {
      if {$library ni $read} {
        log_cmd read_liberty $library
        lappend read $library
      }
    }
  }

  foreach corner $corners {
    log_cmd define_scene $corner -mode $corner -liberty $::env(${corner}_LIB_FILES)
  }
  set_mode [lindex $corners 0]
}

# The stock library step defines corners on one mode when CORNERS is set, and reads LIB_FILES
# when it is not, so both are held back until the constraints are read (pnr/corner_sdc.tcl)
if {![info exists ::env(PNR_MODE_CORNERS)]} {
  set ::env(PNR_MODE_CORNERS) $::env(CORNERS)
  set ::env(PNR_MODE_LIB_FILES) $::env(LIB_FILES)
}
corner_modes_read $::env(PNR_MODE_CORNERS)
set ::env(CORNERS) ""
set ::env(LIB_FILES) ""
