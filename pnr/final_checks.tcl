# Reports after the final report: routed nets and the timing of each corner
source [file join [file dirname [info script]] route_check.tcl]
source [file join [file dirname [info script]] corner_timing.tcl]
