# Recovery and removal of the reset port count once the reset net has buffers, in every mode
foreach corner $::env(CORNERS) {
  set_mode $corner
  unset_path_exceptions -from [get_ports rst_ni]
}
set_mode [lindex $::env(CORNERS) 0]
