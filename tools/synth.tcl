# Synthesis of one top for the ASAP7 slow corner, with path reports
# Usage: gatesyn tools/synth.tcl TOP FILELIST SDC OUTDIR THREADS
lassign $argv top filelist sdc outdir threads
file mkdir $outdir

set libdir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# Standard cells first, because the first library sets the time unit (ps)
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  read_liberty $libdir/asap7sc7p5t_$group
}
foreach macro {fakeram7_64x256 fakeram7_256x256 fakeram7_128x64 fakeram7_2048x39 fakeram7_256x32
  fakeregfile_64x64 fakeregfile_128x64} {
  read_liberty $libdir/$macro.lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# A filelist holds +incdir+ and +define+ lines, nested -f lists and one source a line
set sources {}
set defines {}
proc read_list {path} {
  global sources defines
  set fh [open $path]
  set lines [split [read $fh] "\n"]
  close $fh
  foreach line $lines {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
      continue
    }
    if {[string match "-f *" $line]} {
      read_list [string trim [string range $line 3 end]]
    } elseif {[string match "+incdir+*" $line]} {
      foreach dir [split [string range $line 8 end] +] {
        if {$dir ne ""} {
          read_rtl -include $dir
        }
      }
    } elseif {[string match "+define+*" $line]} {
      foreach name [split [string range $line 8 end] +] {
        if {$name ne ""} {
          lappend defines $name
        }
      }
    } elseif {[string match "-*" $line] || [string match "+*" $line]} {
      error "$path: unknown filelist option $line"
    } else {
      lappend sources $line
    }
  }
}
read_list $filelist
if {[llength $sources] == 0} {
  error "no sources in $filelist"
}

set_thread_count $threads
set_design_rules -same_polarity

# SYNTH_KEEP_UNITS names modules that keep their border, each built in place with the times of the
# whole design, so that cells and area can be counted per unit
set keep_units {}
if {[info exists ::env(SYNTH_KEEP_UNITS)]} {
  set keep_units $::env(SYNTH_KEEP_UNITS)
}
if {[llength $keep_units] > 0} {
  set_keep_hierarchy -in_place {*}$keep_units
}
foreach name [concat ALN_ASAP7_MACROS $defines] {
  read_rtl -define $name
}
read_rtl -top $top {*}$sources
link_design $top
read_sdc $sdc

# SYNTH_TRADEOFF frees the period, so that the run reports the least period the design reaches and
# the paths that set it, where a missed clock would otherwise relax every path
if {[info exists ::env(SYNTH_TRADEOFF)] && $::env(SYNTH_TRADEOFF) ne ""} {
  synthesize -tradeoff $::env(SYNTH_TRADEOFF)
} else {
  synthesize
}
if {[llength $keep_units] > 0} {
  write_netlist -flat -paths $outdir/$top.v
  report_cell_usage
} else {
  write_netlist $outdir/$top.v
}
report_memories

# Only the estimate counts the buffers that layout adds, so report_checks, which times the
# netlist as written, is left out
report_estimate -path_count 4
